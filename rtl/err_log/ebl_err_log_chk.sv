// ============================================================================
// ebl_err_log_chk.sv : assertions of the error logger
// ============================================================================

module ebl_err_log_chk
  import ebl_pkg::*;
#(
    parameter  int NF      = 33,
    parameter  int SOURCES = 6,
    localparam int QUEUES  = SOURCES - 1
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [        NF-1:0]                 quiesce,
    input logic [        NF-1:0]                 flr_ack,
    input logic [        NF-1:0][ ERR_CODES-1:0] status,
    input logic [        NF-1:0]                 first_valid,
    input logic [        NF-1:0][ERR_CODE_W-1:0] first_code,
    input logic                                  req_valid,
    input logic                                  req_ready,
    input logic                                  rsp_valid,
    input logic [   SOURCES-1:0]                 src_valid,
    input logic [   SOURCES-1:0]                 src_live,
    input logic [   SOURCES-1:0][    FUNC_W-1:0] src_owner,
    input logic [   SOURCES-1:0]                 queue_full,
    input logic [    QUEUES-1:0]                 queue_pop,
    input logic [    QUEUES-1:0]                 queue_empty,
    input logic [        NF-1:0]                 lost,
    input logic [        NF-1:0]                 rearm,
    input logic                                  err_valid,
    input logic                                  err_ready,
    input logic [    FUNC_W-1:0]                 err_func,
    input logic [ERR_CODE_W-1:0]                 err_code,
    input logic [     HDR_W-1:0]                 err_hdr
);

  // ==========================================================================
  // Controller event port
  // ==========================================================================

  a_err_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_valid && !err_ready |=> err_valid && $stable({err_func, err_code, err_hdr}));

  a_err_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_valid |-> (err_code != ERR_CODE_W'(ERR_NONE)) && (int'(err_code) < ERR_CODES));

  a_err_reset :
  assert property (@(posedge clk) !rst_n |-> !err_valid);

  a_bus_reset :
  assert property (@(posedge clk) !rst_n |=> !req_ready);

  // ==========================================================================
  // Event queues
  // ==========================================================================

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_pop & queue_empty) == '0);

  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(queue_pop));

  // Queued or lost
  localparam int FIDX_W = (NF > 1) ? $clog2(NF) : 1;

  for (genvar s = 0; s < SOURCES; s++) begin : g_src
    a_queued_or_lost :
    assert property (@(posedge clk) disable iff (!rst_n)
      src_live[s] && queue_full[s] |=> lost[$past(src_owner[s][FIDX_W-1:0])]);
  end

  // ==========================================================================
  // Register bus
  // ==========================================================================

  logic outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
    end else if (req_valid && req_ready) begin
      outstanding <= 1'b1;
    end else if (rsp_valid) begin
      outstanding <= 1'b0;
    end
  end

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> outstanding);

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding && !rsp_valid |-> !req_valid);

  // ==========================================================================
  // Per-function state
  // ==========================================================================

  for (genvar f = 0; f < NF; f++) begin : g_func
    a_reset_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
      quiesce[f] |=> (status[f] == '0) && !first_valid[f]);

    a_ack_quiesced :
    assert property (@(posedge clk) disable iff (!rst_n) flr_ack[f] |-> $past(quiesce[f]));

    // Capture kept until cleared
    a_first_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      first_valid[f] && !rearm[f] && !quiesce[f] |=> first_valid[f] && $stable(first_code[f]));

    // Captured code has status
    a_first_has_status :
    assert property (@(posedge clk) disable iff (!rst_n)
      first_valid[f] |-> |(status[f] & (ERR_CODES'(1) << first_code[f])));
  end

  logic unused;
  assign unused = ^src_valid;

endmodule

bind ebl_err_log ebl_err_log_chk #(
    .NF     (NF),
    .SOURCES(SOURCES)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .quiesce    (func.quiesce),
    .flr_ack    (flr_ack),
    .status     (status),
    .first_valid(first_valid),
    .first_code (first_code),
    .req_valid  (regs.req_valid),
    .req_ready  (regs.req_ready),
    .rsp_valid  (regs.rsp_valid),
    .src_valid  (src_valid),
    .src_live   (src_live),
    .src_owner  (src_owner),
    .queue_full (queue_full),
    .queue_pop  (queue_pop),
    .queue_empty(queue_empty),
    .lost       (lost),
    .rearm      (rearm),
    .err_valid  (err_valid),
    .err_ready  (err_ready),
    .err_func   (err_func),
    .err_code   (err_code),
    .err_hdr    (err_hdr)
);
