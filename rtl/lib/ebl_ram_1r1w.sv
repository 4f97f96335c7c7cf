// ============================================================================
// ebl_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module ebl_ram_1r1w #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 64,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  // Register-file tiling above the flop limit
  localparam int MACRO_W    = 64;
  localparam int TILE_D     = (DEPTH % 128 == 0) ? 128 : 64;
  localparam bit FITS_TILES = (DEPTH % 64 == 0) && (WIDTH * DEPTH > 4096);
  localparam int COLS       = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int ROWS       = DEPTH / TILE_D;
  localparam int TILE_A     = $clog2(TILE_D);

`ifdef EBL_RAM_MACROS
  localparam bit USE_MACROS = 1'b1;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS && FITS_TILES) begin : g_macro
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [        ROWS-1:0][COLS*MACRO_W-1:0] row_rdata;
    logic [COLS*MACRO_W-1:0]                   wide_wdata;
    logic [       ROW_W-1:0]                   wrow;
    logic [       ROW_W-1:0]                   rrow;
    logic [       ROW_W-1:0]                   rrow_q;

    assign wide_wdata = (COLS * MACRO_W)'(wdata);
    assign wrow       = (ROWS > 1) ? ROW_W'(waddr >> TILE_A) : '0;
    assign rrow       = (ROWS > 1) ? ROW_W'(raddr >> TILE_A) : '0;

    always_ff @(posedge clk) begin
      if (re) begin
        rrow_q <= rrow;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (TILE_D == 128) begin : g_128
          fakeregfile_128x64 u_tile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (re && (rrow == ROW_W'(r))),
              .raddr_in (raddr[TILE_A-1:0]),
              .rdata_out(row_rdata[r][c*MACRO_W+:MACRO_W]),
              .wen_in   (we && (wrow == ROW_W'(r))),
              .waddr_in (waddr[TILE_A-1:0]),
              .wdata_in (wide_wdata[c*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end else begin : g_64
          fakeregfile_64x64 u_tile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (re && (rrow == ROW_W'(r))),
              .raddr_in (raddr[TILE_A-1:0]),
              .rdata_out(row_rdata[r][c*MACRO_W+:MACRO_W]),
              .wen_in   (we && (wrow == ROW_W'(r))),
              .waddr_in (waddr[TILE_A-1:0]),
              .wdata_in (wide_wdata[c*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end
      end
    end

    // Rows are padded to a power of two so the select stays inside the array.
    logic [(1<<ROW_W)-1:0][COLS*MACRO_W-1:0] row_rdata_pad;

    assign row_rdata_pad = $bits(row_rdata_pad)'(row_rdata);
    assign rdata         = WIDTH'(row_rdata_pad[rrow_q]);
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    // a read of the address being written returns the old word, and a read
    // past the last row returns zero
    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
      if (re) begin
        rdata <= ({1'b0, raddr} < (ADDR_W + 1)'(DEPTH)) ? mem[raddr] : '0;
      end
    end
  end

endmodule
