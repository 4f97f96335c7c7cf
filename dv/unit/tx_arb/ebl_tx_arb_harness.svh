// ============================================================================
// ebl_tx_arb_harness.svh : arbiter under test with its interfaces
// ============================================================================

  // ==========================================================================
  // Clock, reset and interfaces
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;
  int   cycle;
  int   fails;

  always #1 clk = ~clk;

  ebl_ctl_tx_if ctl ();
  ebl_fc_if fc ();
  ebl_func_if #(.NF(NF)) func ();
  ebl_reg_if regs ();
  ebl_tx_src_if #(.NF(NF)) srcs[TX_SOURCES] ();
  ebl_tx_cpl_if cpl ();
  ebl_tag_issue_if tag_issue ();
  logic [NF-1:0] flr_ack;
  logic          link_up;

  // the block's copy of link_up is registered
  always @(posedge clk) begin
    func.link_up <= link_up;
  end

  ebl_tx_arb #(
      .NF(NF)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_up   (link_up),
      .func      (func),
      .flr_ack   (flr_ack),
      .ctl       (ctl),
      .fc        (fc),
      .regs      (regs),
      .src_dma_rd(srcs[0]),
      .src_dma_wr(srcs[1]),
      .src_walk  (srcs[2]),
      .src_ring  (srcs[3]),
      .src_inv_wr(srcs[4]),
      .src_msix  (srcs[5]),
      .cpl       (cpl),
      .tag_issue (tag_issue)
  );

  // ==========================================================================
  // Failures and watchdog
  // ==========================================================================

  function automatic void fail(input string reason);
    $display("EBL_TEST_FAIL %s (cycle %0d)", reason, cycle);
    $error("%s", reason);
    fails++;
    if (fails >= MAX_FAILS) begin
      $display("EBL_TEST_FAIL too many failures");
      $finish;
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $display("EBL_TEST_FAIL watchdog");
      $error("watchdog");
      $finish;
    end
  end
