// ============================================================================
// ebl_ram_1rw.sv : single-port RAM wrapper
// ============================================================================

module ebl_ram_1rw #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 64,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // Macro tiling above the flop limit
  localparam int MACRO_W    = 256;
  localparam int TILE_D     = (DEPTH % 256 == 0) ? 256 : 64;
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
    logic [       ROW_W-1:0]                   row_sel;
    logic [       ROW_W-1:0]                   row_sel_q;

    assign wide_wdata = (COLS * MACRO_W)'(wdata);
    assign row_sel    = (ROWS > 1) ? ROW_W'(addr >> TILE_A) : '0;

    always_ff @(posedge clk) begin
      if (en && !we) begin
        row_sel_q <= row_sel;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (TILE_D == 256) begin : g_256
          fakeram7_256x256 u_tile (
              .clk    (clk),
              .ce_in  (en && (row_sel == ROW_W'(r))),
              .we_in  (we),
              .addr_in(addr[TILE_A-1:0]),
              .wd_in  (wide_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end else begin : g_64
          fakeram7_64x256 u_tile (
              .clk    (clk),
              .ce_in  (en && (row_sel == ROW_W'(r))),
              .we_in  (we),
              .addr_in(addr[TILE_A-1:0]),
              .wd_in  (wide_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end
      end
    end

    // Rows are padded to a power of two so the select stays inside the array.
    logic [(1<<ROW_W)-1:0][COLS*MACRO_W-1:0] row_rdata_pad;

    assign row_rdata_pad = $bits(row_rdata_pad)'(row_rdata);
    assign rdata         = WIDTH'(row_rdata_pad[row_sel_q]);
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= ({1'b0, addr} < (ADDR_W + 1)'(DEPTH)) ? mem[addr] : '0;
        end
      end
    end
  end

endmodule
