// ============================================================================
// ebl_xfence_inv_formal.sv : proof harness of the fence wait
// ============================================================================

module ebl_xfence_inv_formal
  import ebl_pkg::*;
#(
    parameter  int NF     = 2,
    localparam int IDX_W  = 12,
    localparam int FIDX_W = (NF > 1) ? $clog2(NF) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [NF-1:0] noncur_idle,

    input logic [   NF-1:0]            bme,
    input logic [   NF-1:0]            cmd_live,
    input logic [   NF-1:0]            cmd_pending,
    input logic [   NF-1:0][IDX_W-1:0] cmd_head,
    input logic [   NF-1:0]            line_ready,
    input logic [SEG_W-1:0]            line_rdata,
    input logic [   NF-1:0]            wait_end
);

  // trusted from the fourth cycle after a flip on
  localparam int SETTLE = 4;

  // ==========================================================================
  // Unit
  // ==========================================================================

  ebl_inv_if #(.NF(NF)) inv ();
  ebl_fence_if #(.NF(NF)) fence ();

  assign fence.noncur_idle = noncur_idle;

  logic                      line_re;
  logic         [FIDX_W-1:0] line_raddr;
  logic         [    NF-1:0] inv_advance;
  logic         [    NF-1:0] parked;
  logic                      err_valid;
  logic         [FUNC_W-1:0] err_func;
  ebl_cmd_err_e              err_kind;
  logic                      wait_valid;
  logic         [FUNC_W-1:0] wait_func;
  logic         [  PA_W-1:0] wait_addr;
  logic         [      31:0] wait_value;
  logic                      wait_irq;
  logic         [ VEC_W-1:0] wait_vector;
  logic         [    NF-1:0] exec_idle;

  ebl_inval_exec #(
      .NF(NF)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .inv        (inv),
      .fence      (fence),
      .bme        (bme),
      .cmd_live   (cmd_live),
      .cmd_pending(cmd_pending),
      .cmd_head   (cmd_head),
      .line_ready (line_ready),
      .line_re    (line_re),
      .line_raddr (line_raddr),
      .line_rdata (line_rdata),
      .inv_advance(inv_advance),
      .parked     (parked),
      .err_valid  (err_valid),
      .err_func   (err_func),
      .err_kind   (err_kind),
      .wait_valid (wait_valid),
      .wait_func  (wait_func),
      .wait_addr  (wait_addr),
      .wait_value (wait_value),
      .wait_irq   (wait_irq),
      .wait_vector(wait_vector),
      .wait_end   (wait_end),
      .exec_idle  (exec_idle)
  );

  // ==========================================================================
  // Reset at the start
  // ==========================================================================

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Status writes in flight
  // ==========================================================================

  // The status write path ends a WAIT only after it has been issued, once.
  logic [NF-1:0] wait_out_q;

  always_ff @(posedge clk) begin
    for (int f = 0; f < NF; f++) begin
      if (!rst_n) begin
        wait_out_q[f] <= 1'b0;
      end else if (wait_valid && wait_func == FUNC_W'(f)) begin
        wait_out_q[f] <= 1'b1;
      end else if (wait_end[f]) begin
        wait_out_q[f] <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n && started) begin
      assume ((wait_end & ~wait_out_q) == '0);
    end
  end

  // ==========================================================================
  // Trusted idle samples
  // ==========================================================================

  localparam int SINCE_W = $clog2(SETTLE + 1);

  logic [NF-1:0]              flip;
  logic [NF-1:0][SINCE_W-1:0] since_q;
  logic [NF-1:0]              trusted;
  logic [NF-1:0]              trusted_q1;
  logic [NF-1:0]              trusted_q2;
  logic [NF-1:0]              flip_q1;

  always_comb begin
    for (int f = 0; f < NF; f++) begin
      flip[f]    = inv.valid && inv.func == FUNC_W'(f);
      trusted[f] = noncur_idle[f] && int'(since_q[f]) >= SETTLE && !flip[f];
    end
  end

  always_ff @(posedge clk) begin
    for (int f = 0; f < NF; f++) begin
      if (!rst_n) begin
        since_q[f]    <= SINCE_W'(SETTLE);
        trusted_q1[f] <= 1'b0;
        trusted_q2[f] <= 1'b0;
        flip_q1[f]    <= 1'b0;
      end else begin
        if (flip[f]) begin
          since_q[f] <= SINCE_W'(1);
        end else if (int'(since_q[f]) < SETTLE) begin
          since_q[f] <= since_q[f] + 1'b1;
        end
        trusted_q1[f] <= trusted[f];
        trusted_q2[f] <= trusted_q1[f];
        flip_q1[f]    <= flip[f];
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // An invalidation of a function is broadcast, and a WAIT of it completes,
  // only two cycles after a sample of its idle flag taken at least four
  // cycles after its last flip, with no flip since the sample.
  logic [NF-1:0] wait_done;
  logic [NF-1:0] untrusted;

  always_comb begin
    for (int f = 0; f < NF; f++) begin
      wait_done[f] = wait_valid && wait_func == FUNC_W'(f);
      untrusted[f] = (flip[f] || wait_done[f]) && !(trusted_q2[f] && !flip_q1[f]);
    end
  end

  fence_trusted :
  assert property (@(posedge clk) !(rst_n && started && untrusted != '0));

  // epochs follow the flips
  logic [NF-1:0] epoch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_q <= '0;
    end else begin
      epoch_q <= epoch_q ^ flip;
    end
  end

  epoch_follows :
  assert property (@(posedge clk) !(rst_n && started) || inv.epoch == epoch_q);

  // reached: a WAIT completes after an invalidation of its function
  logic [NF-1:0] flipped_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flipped_q <= '0;
    end else begin
      flipped_q <= flipped_q | flip;
    end
  end

  wait_after_flip :
  cover property (@(posedge clk) rst_n && started && (wait_done & flipped_q) != '0);

endmodule
