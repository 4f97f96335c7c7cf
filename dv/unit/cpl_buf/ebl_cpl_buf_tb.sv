// ============================================================================
// ebl_cpl_buf_tb.sv : unit testbench of the completion reassembly buffer
// ============================================================================

module ebl_cpl_buf_tb
  import ebl_pkg::*;
#(
    parameter int NUM_TAGS    = 512,
    parameter int RDBUF_BYTES = 131072
);

  localparam int NF = 4;
  localparam int BLK_NUM = RDBUF_BYTES / BLK_BYTES;
  localparam int BLK_ID_W = $clog2(BLK_NUM);
  localparam int BANKS = 8;
  localparam int ROWS = BLK_NUM / BANKS;
  localparam int ITAGS = int_pool(NF);
  localparam int CTX_DEPTH = NUM_TAGS + ITAGS;
  localparam int WATCHDOG = 400000;
  localparam int QUARANTINE_CYCLES = 300;

  // cycles from the retire of a read's last chunk to its last R beat, with
  // R accepted every cycle and this testbench's retire queue as the retire
  // term
  localparam int DRAIN_LATENCY = 32;
  localparam int DRAIN_BOUND = BLK_NUM + 3 * RD_SLOTS + DRAIN_LATENCY;

  // completion kinds the link can send
  typedef enum int {
    K_GOOD,
    K_UNEXP_TAG,
    K_WRONG_RID,
    K_BAD_BC,
    K_BAD_LA,
    K_BAD_LEN,
    K_OVERLAP,
    K_POISON,
    K_UR,
    K_CA,
    K_MALFORMED,
    K_LONG
  } kind_e;

  typedef enum int {
    T_FREE,
    T_ACTIVE,
    T_COMPLETE,
    T_RETIRED
  } tstate_e;

  typedef struct {
    int     tag;
    longint start;
    int     bytes_left;
    int     len_dw;
    int     nonce;
    kind_e  kind;
    int     rid_func;
    int     gap;
    int     retire_after;
  } cpl_t;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  ebl_func_if #(.NF(NF)) func ();
  ebl_cpl_lane_if cpl ();
  ebl_rdctx_if #(.BLK_ID_W(BLK_ID_W)) rdctx ();
  ebl_axi_dma_if #(.NF(NF)) axi ();
  ebl_icpl_if icpl_walk ();
  ebl_icpl_if icpl_inval ();
  ebl_err_ev_if err0 ();
  ebl_err_ev_if err1 ();
  ebl_err_ev_if err_tmo ();
  logic [NF-1:0] flr_ack;

  ebl_cpl_buf #(
      .NF         (NF),
      .NUM_TAGS   (NUM_TAGS),
      .RDBUF_BYTES(RDBUF_BYTES),
      .BLK_ID_W   (BLK_ID_W)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .func      (func.unit),
      .flr_ack   (flr_ack),
      .cpl       (cpl.dst),
      .rdctx     (rdctx.buffer),
      .axi_r     (axi.rd_chan),
      .icpl_walk (icpl_walk.src),
      .icpl_inval(icpl_inval.src),
      .err0      (err0.src),
      .err1      (err1.src),
      .err_tmo   (err_tmo.src)
  );

  function automatic logic [RID_W-1:0] rid_of(int f);
    return RID_W'(16'h0300 + f * 9);
  endfunction

  initial begin
    func.link_up   = 1'b1;
    func.bme       = '1;
    func.mps       = '0;
    func.mrrs      = '0;
    func.msix_en   = '0;
    func.msix_mask = '0;
    func.quiesce   = '0;
    for (int f = 0; f < NF; f++) begin
      func.rid[f] = rid_of(f);
    end
  end

  // ==========================================================================
  // Failure reporting
  // ==========================================================================

  int errors = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string reason);
    errors++;
    $display("EBL_TEST_FAIL %s (cycle %0d)", reason, cycle);
    $error("%s", reason);
  endtask

  // host memory, a byte per address and read
  function automatic logic [7:0] mem_byte(longint addr, int nonce);
    return 8'((addr * 37) ^ (addr >> 7) ^ (nonce * 101) ^ 8'h5A);
  endfunction

  // ==========================================================================
  // Reference state, from the contract
  // ==========================================================================

  // slots
  bit                      s_open             [ RD_SLOTS];
  int                      s_id               [ RD_SLOTS];
  int                      s_func             [ RD_SLOTS];
  longint                  s_addr             [ RD_SLOTS];
  int                      s_len              [ RD_SLOTS];
  int                      s_nonce            [ RD_SLOTS];
  bit                      s_armerr           [ RD_SLOTS];
  int                      s_chunks           [ RD_SLOTS];
  int                      s_ctag             [ RD_SLOTS] [32];
  longint                  s_cstart           [ RD_SLOTS] [32];
  int                      s_cbytes           [ RD_SLOTS] [32];
  int                      s_cresp            [ RD_SLOTS] [32];
  int                      id_queue           [      256] [ $];
  int                      free_slots         [        $];

  // tags
  tstate_e                 t_state            [CTX_DEPTH];
  bit                      t_live             [CTX_DEPTH];
  bit                      t_internal         [CTX_DEPTH];
  int                      t_dest             [CTX_DEPTH];
  int                      t_func             [CTX_DEPTH];
  int                      t_slot             [CTX_DEPTH];
  longint                  t_start            [CTX_DEPTH];
  int                      t_bytes            [CTX_DEPTH];
  int                      t_block_count      [CTX_DEPTH];
  int                      t_recv             [CTX_DEPTH];
  bit                      t_term             [CTX_DEPTH];
  bit                      t_drop             [CTX_DEPTH];
  bit                      t_err              [CTX_DEPTH];
  int                      t_nonce            [CTX_DEPTH];
  int                      t_blocks           [CTX_DEPTH] [ 8];
  int                      t_icpl_status      [CTX_DEPTH];
  bit                      t_icpl_expect      [CTX_DEPTH];
  int                      free_tags          [        $];
  int                      free_itags         [        $];
  int                      itag_issued        [        $];
  int                      quarantine_tag     [        $];
  int                      quarantine_until   [        $];

  // blocks
  int                      free_rows          [    BANKS] [ $];
  bit                      blk_owned          [  BLK_NUM];

  // completions waiting on the link
  cpl_t                    pool               [        $];
  cpl_t                    late               [        $];
  int                      retire_q           [        $];
  ebl_retire_e             retire_why         [        $];
  bit                      ordered_link = 0;

  // expected error events per lane
  int                      expect_code        [     SEGS] [ $];
  int                      expect_func        [     SEGS] [ $];
  logic        [HDR_W-1:0] expect_hdr         [     SEGS] [ $];

  // expected timeout events, on whichever lane port is free
  int                      expect_timeout_func[        $];
  int                      expect_timeout_tag [        $];

  // counters for the summary
  int                      bursts_done = 0;
  int                      beats_seen = 0;
  int                      icpl_seen = 0;
  int                      events_seen = 0;

  `include "ebl_cpl_buf_tb_stimulus.svh"

  `include "ebl_cpl_buf_tb_checks.svh"

  `include "ebl_cpl_buf_tb_cases.svh"

  // ==========================================================================
  // Main sequence and watchdog
  // ==========================================================================

  initial begin
    rst_n = 1'b0;
    for (int l = 0; l < SEGS; l++) begin
      expect_code[l].delete();
    end
    init_pools();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    if ($test$plusargs("dup_realloc")) begin
      phase_dup_realloc();
    end else begin
      phase_same_tag();
      phase_random(60, 100, "random");
      phase_id_order();
      phase_bad();
      phase_drain_race();
      phase_retire();
      phase_internal();
      phase_flr();
      phase_drain_bound(0);
      phase_drain_bound(3);
      phase_random(300, 60, "random with backpressure");

      $display("bank write queues: peak %0d entries, full in %0d cycles", write_queue_peak,
               write_queue_full_cycles);
      if (write_queue_full_cycles == 0) fail("no bank write queue filled");
    end
    if (errors == 0) begin
      $display("EBL_TEST_PASS %0d bursts, %0d beats, %0d events, %0d internal answers",
               bursts_done, beats_seen, events_seen, icpl_seen);
    end else begin
      $display("EBL_TEST_FAIL %0d mismatches", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("EBL_TEST_FAIL watchdog");
    $error("watchdog");
    $finish;
  end

endmodule
