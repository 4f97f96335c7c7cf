// ============================================================================
// ebl_mmio_harness.svh : MMIO target with its interfaces and clock
// ============================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;
  int   cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string text);
    errors++;
    $display("EBL_TEST_FAIL %s", text);
  endfunction

  // ==========================================================================
  // Device under test
  // ==========================================================================

  ebl_func_if #(.NF(NF)) func ();
  ebl_hreq_if hreq ();
  ebl_axi_mmio_if axi ();
  ebl_tx_cpl_if cpl ();
  ebl_reg_if reg_err ();
  ebl_reg_if reg_dma ();
  ebl_reg_if reg_walk ();
  ebl_reg_if reg_inval ();
  ebl_reg_if reg_tx ();
  ebl_reg_if reg_msix ();
  ebl_err_ev_if err ();

  logic [NF-1:0] flr_ack;

  ebl_mmio #(
      .NF     (NF),
      .NUM_VFS(NF - 1)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .func     (func),
      .flr_ack  (flr_ack),
      .hreq     (hreq),
      .axi      (axi),
      .cpl      (cpl),
      .reg_err  (reg_err),
      .reg_dma  (reg_dma),
      .reg_walk (reg_walk),
      .reg_inval(reg_inval),
      .reg_tx   (reg_tx),
      .reg_msix (reg_msix),
      .err      (err)
  );

  // ==========================================================================
  // Function state
  // ==========================================================================

  initial begin
    func.link_up   = 1'b1;
    func.bme       = '1;
    func.mps       = '0;
    func.mrrs      = '0;
    func.msix_en   = '0;
    func.msix_mask = '0;
    func.quiesce   = '0;
    for (int f = 0; f < NF; f++) func.rid[f] = RID_W'(f);
  end
