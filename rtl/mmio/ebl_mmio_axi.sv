// ============================================================================
// ebl_mmio_axi.sv : MMIO AXI4 master channels and write tracking
// ============================================================================

module ebl_mmio_axi
  import ebl_pkg::*;
#(
    parameter int NF       = 33,
    parameter int WR_OUT_W = 6
) (
    input logic               clk,
    input logic               rst_n,
          ebl_axi_mmio_if.mst axi,

    // window write from the head of the request queue
    input  logic                 win_valid,
    output logic                 win_taken,
    input  logic [   FUNC_W-1:0] win_func,
    input  logic [   BAR0_W-1:0] win_offset,
    input  logic                 win_two_dw,
    input  logic [          3:0] win_first_be,
    input  logic [          3:0] win_last_be,
    input  logic [MM_DATA_W-1:0] win_data,

    // forwarded doorbell
    input  logic              db_valid,
    output logic              db_ready,
    input  logic [FUNC_W-1:0] db_func,
    input  logic [  DB_W-1:0] db_index,
    input  logic [      31:0] db_value,
    input  logic              db_commit,
    input  logic [FUNC_W-1:0] db_commit_func,

    // window reads
    input  logic                 ar_valid,
    output logic                 ar_ready,
    input  logic [  MM_ID_W-1:0] ar_id,
    input  logic [MM_ADDR_W-1:0] ar_addr,
    input  logic [          2:0] ar_size,
    output logic                 r_valid,
    output logic [  MM_ID_W-1:0] r_id,
    output logic [MM_DATA_W-1:0] r_data,
    output logic [          1:0] r_resp,

    // writes committed and not yet answered, per function
    output logic [NF-1:0][WR_OUT_W-1:0] wr_out,
    output logic                        busy
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int WR_CAP = 16;
  localparam int ISSUED_W = $clog2(WR_CAP + 1);
  localparam int CHAN_DEPTH = 2;
  localparam int CHAN_CNT_W = $clog2(CHAN_DEPTH + 1);
  localparam int AW_W = MM_ID_W + MM_ADDR_W + 3;
  localparam int W_W = MM_DATA_W + MM_STRB_W;
  localparam logic [2:0] SIZE_4B = 3'd2;
  localparam logic [2:0] SIZE_8B = 3'd3;

  // ==========================================================================
  // Write source selection
  // ==========================================================================

  logic                 issue_ok;
  logic                 prefer_db;
  logic                 aw_full;
  logic                 w_full;
  logic                 aw_empty;
  logic                 w_empty;
  logic [ ISSUED_W-1:0] issued;
  logic                 issue;
  logic [  MM_ID_W-1:0] issue_id;
  logic [MM_ADDR_W-1:0] issue_addr;
  logic [          2:0] issue_size;
  logic [MM_DATA_W-1:0] issue_data;
  logic [MM_STRB_W-1:0] issue_strb;
  logic                 b_taken;

  assign issue_ok  = !aw_full && !w_full && (int'(issued) < WR_CAP);
  assign win_taken = win_valid && issue_ok && (!db_valid || !prefer_db);
  assign db_ready  = db_valid && issue_ok && (!win_valid || prefer_db);
  assign issue     = win_taken || db_ready;

  always_comb begin
    // Writes and doorbells of a function share ID {f, 0}, so its B
    // responses return in issue order.
    if (db_ready) begin
      issue_id   = {db_func, 1'b0};
      issue_addr = MM_DOORBELL_BASE | MM_ADDR_W'({db_index, 2'b00});
      issue_size = SIZE_4B;
      issue_data = {db_value, db_value};
      issue_strb = db_index[0] ? 8'hF0 : 8'h0F;
    end else begin
      issue_id = {win_func, 1'b0};
      issue_addr = MM_ADDR_W'(win_offset);
      issue_size = win_two_dw ? SIZE_8B : SIZE_4B;
      issue_data = win_two_dw ? win_data : {win_data[31:0], win_data[31:0]};
      issue_strb = win_two_dw ? {win_last_be, win_first_be}
                 : (win_offset[2] ? {win_first_be, 4'h0} : {4'h0, win_first_be});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_db <= 1'b0;
    end else if (issue) begin
      prefer_db <= win_taken;
    end
  end

  // ==========================================================================
  // AW and W channels
  // ==========================================================================

  logic [CHAN_CNT_W-1:0] aw_count;
  logic [CHAN_CNT_W-1:0] w_count;

  ebl_sync_fifo #(
      .WIDTH(AW_W),
      .DEPTH(CHAN_DEPTH)
  ) u_aw (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (issue),
      .push_data({issue_id, issue_addr, issue_size}),
      .full     (aw_full),
      .pop      (!aw_empty && axi.awready),
      .pop_data ({axi.awid, axi.awaddr, axi.awsize}),
      .empty    (aw_empty),
      .count    (aw_count)
  );

  ebl_sync_fifo #(
      .WIDTH(W_W),
      .DEPTH(CHAN_DEPTH)
  ) u_w (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (issue),
      .push_data({issue_data, issue_strb}),
      .full     (w_full),
      .pop      (!w_empty && axi.wready),
      .pop_data ({axi.wdata, axi.wstrb}),
      .empty    (w_empty),
      .count    (w_count)
  );

  assign axi.awvalid = rst_n && !aw_empty;
  assign axi.awuser  = axi.awid[MM_ID_W-1:1];
  assign axi.wvalid  = rst_n && !w_empty;
  assign axi.wlast   = 1'b1;
  assign axi.bready  = rst_n;
  assign b_taken     = axi.bvalid;

  // ==========================================================================
  // Outstanding writes
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
      wr_out <= '0;
    end else begin
      issued <= issued + ISSUED_W'(issue) - ISSUED_W'(b_taken);
      for (int f = 0; f < NF; f++) begin
        wr_out[f] <= wr_out[f]
                     + WR_OUT_W'(win_taken && (win_func == FUNC_W'(f)))
                     + WR_OUT_W'(db_commit && (db_commit_func == FUNC_W'(f)))
                     - WR_OUT_W'(b_taken && (axi.bid[MM_ID_W-1:1] == FUNC_W'(f)));
      end
    end
  end

  // ==========================================================================
  // AR and R channels
  // ==========================================================================

  assign axi.arvalid = ar_valid;
  assign axi.arid    = ar_id;
  assign axi.araddr  = ar_addr;
  assign axi.arsize  = ar_size;
  assign axi.aruser  = ar_id[MM_ID_W-1:1];
  assign ar_ready    = axi.arready;
  assign axi.rready  = rst_n;
  assign r_valid     = rst_n && axi.rvalid;
  assign r_id        = axi.rid;
  assign r_data      = axi.rdata;
  assign r_resp      = axi.rresp;
  assign busy        = issued != '0;

  logic unused_axi;
  assign unused_axi = ^{axi.bresp, axi.bid[0], axi.rlast, aw_count, w_count};

endmodule
