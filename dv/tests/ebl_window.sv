// ============================================================================
// ebl_window.sv : window reads beside slow and hung functions
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  localparam bit [31:0] TIMEOUT = 32'h0000_2000;

  int    func_a;
  int    func_b;

  `include "ebl_case_common.svh"

  // Kept at module level because Verilator copies a task local that forked
  // threads only read into each thread as it forks, and the later write of
  // the parent would not reach them.
  bit    stop_retry;

  // ==========================================================================
  // Window reads
  // ==========================================================================

  localparam int WIN_BASE = 16'h2000;

  task automatic window_read(int f, int offset, output int status, output bit [31:0] data,
                             output longint took);
    longint begun;
    begun = cycle;
    tb_top.drv.mmio_read(f, 0, offset, data, status);
    took = cycle - begun;
  endtask

  // worst of serial window reads
  task automatic window_latency(int f, int count, output longint worst, input int offset = WIN_BASE);
    int        status;
    bit [31:0] data;
    longint    took;
    worst = 0;
    for (int i = 0; i < count; i++) begin
      bit [63:0] value;
      int        at;
      at = offset + 8 * (i % 64);
      window_read(f, at, status, data, took);
      value = tb_top.gpu.read_reg(f, MM_ADDR_W'(at));
      if (status != CPL_SC)
        fail($sformatf("window read %h of function %0d answered status %0d", at, f, status));
      else if (data != value[31:0])
        fail($sformatf("window read %h of function %0d returned %h, expected %h", at, f, data,
                       value[31:0]));
      if (took > worst) worst = took;
    end
  endtask

  function automatic longint usual_bound(longint alone);
    return alone + alone / 2 + 50;
  endfunction

  task automatic set_win_timeout(bit [31:0] value);
    tb_top.drv.reg_write(0, REG_WIN_TIMEOUT, value);
    tb_top.drv.sync(0);
  endtask

  task automatic test_win_slow_vf();
    localparam int SLOW = WIN_BASE + 16'h800;
    int        status;
    bit [31:0] data;
    longint    took;
    longint    alone;
    longint    beside;
    bit        slow_done;

    set_win_timeout(32'h0000_8000);
    window_latency(func_b, 32, alone);
    tb_top.gpu.set_read_delay(func_a, SLOW, 20000);
    slow_done = 0;
    fork
      begin
        window_read(func_a, SLOW, status, data, took);
        slow_done = 1;
      end
    join_none
    tb_top.idle(200);
    window_latency(func_b, 64, beside);
    $display("EBL_MEASURE win_latency_f%0d %0d cycles beside a slow read, %0d alone", func_b,
             beside, alone);
    if (slow_done) fail("the slow window read finished before its register answered");
    if (beside > usual_bound(alone))
      fail($sformatf("window reads of function %0d took up to %0d cycles beside a slow read, %0d alone",
                     func_b, beside, alone));
    while (!slow_done) @(posedge tb_top.clk);
    note($sformatf("slow window read of function %0d answered after %0d cycles", func_a, took));
    if (status != CPL_SC || data != 32'(tb_top.gpu.read_reg(func_a, SLOW)))
      fail($sformatf("slow window read answered status %0d data %h", status, data));
    if (took < 20000) fail($sformatf("slow window read answered after %0d cycles", took));
  endtask

  task automatic test_win_timeout_late();
    localparam int LOST  = WIN_BASE + 16'h808;
    localparam int LOST2 = WIN_BASE + 16'h810;
    localparam bit [31:0] WIN_TIMEOUT_SET = 32'h0000_1000;
    int        status[3];
    bit [31:0] data;
    longint    took[3];
    longint    alone;
    longint    after;

    set_win_timeout(WIN_TIMEOUT_SET);
    window_latency(func_a, 16, alone);

    // unanswered read gets CA
    tb_top.gpu.set_read_hang(func_a, LOST, 1);
    tb_top.gpu.set_read_hang(func_a, LOST2, 1);
    expect_event(func_a, ERR_CA_SENT);
    window_read(func_a, LOST, status[0], data, took[0]);
    $display("EBL_MEASURE win_timeout_ca %0d cycles for a timeout of %0d", took[0],
             WIN_TIMEOUT_SET);
    if (status[0] != CPL_CA) fail($sformatf("lost window read answered status %0d", status[0]));
    if (took[0] < WIN_TIMEOUT_SET * 7 / 8 || took[0] > WIN_TIMEOUT_SET + alone + 100)
      fail($sformatf("lost window read answered after %0d cycles, timeout %0d", took[0],
                     WIN_TIMEOUT_SET));

    // both IDs held, immediate CA
    expect_event(func_a, ERR_CA_SENT);
    window_read(func_a, LOST2, status[1], data, took[1]);
    if (status[1] != CPL_CA) fail($sformatf("second lost window read answered status %0d", status[1]));
    expect_event(func_a, ERR_CA_SENT);
    window_read(func_a, WIN_BASE, status[2], data, took[2]);
    $display("EBL_MEASURE win_both_ids_held_ca %0d cycles", took[2]);
    if (status[2] != CPL_CA || took[2] > alone + 100)
      fail($sformatf("read with both IDs held answered status %0d after %0d cycles", status[2],
                     took[2]));

    // late answers dropped, IDs reused
    tb_top.gpu.set_read_hang(func_a, LOST, 0);
    tb_top.gpu.set_read_hang(func_a, LOST2, 0);
    tb_top.gpu.release_hung(func_a, 50);
    tb_top.idle(500);
    if (tb_top.gpu.hung_count() != 0) fail("late window answers not taken by the block");
    foreach (host_replies[tag])
      if (host_replies[tag].size() != 0)
        fail($sformatf("a late window answer reached the host: %s", host_replies[tag][0].sprint()));
    window_latency(func_a, 16, after);
    if (after > usual_bound(alone))
      fail($sformatf("window reads after the late answers took %0d cycles, %0d before", after,
                     alone));
  endtask

  task automatic test_win_hung_vf();
    localparam bit [31:0] WIN_TIMEOUT_SET = 32'h0000_1000;
    longint alone[2];
    longint beside[2];
    int     others[2];
    int     retries;
    int     answered_ca;

    others = '{0, func_b};
    set_win_timeout(WIN_TIMEOUT_SET);
    foreach (others[i]) window_latency(others[i], 32, alone[i]);

    // VF hung, driver retrying
    for (int i = 0; i < 64; i++) tb_top.gpu.set_read_hang(func_a, WIN_BASE + 8 * i, 1);
    allow_event_of(func_a, ERR_CA_SENT);
    stop_retry = 0;
    retries    = 0;
    answered_ca = 0;
    for (int thread = 0; thread < 4; thread++)
      fork
        while (!stop_retry) begin
          int        status;
          bit [31:0] data;
          longint    took;
          window_read(func_a, WIN_BASE + 8 * (retries % 64), status, data, took);
          retries++;
          if (status == CPL_CA) answered_ca++;
          else fail($sformatf("hung window read answered status %0d", status));
        end
      join_none
    tb_top.idle(int'(2 * WIN_TIMEOUT_SET));
    fork
      window_latency(others[0], 64, beside[0]);
      window_latency(others[1], 64, beside[1], WIN_BASE + 16'h400);
    join
    stop_retry = 1;
    foreach (others[i]) begin
      $display("EBL_MEASURE win_latency_f%0d %0d cycles beside a hung VF, %0d alone", others[i],
               beside[i], alone[i]);
      if (beside[i] > usual_bound(alone[i]))
        fail($sformatf("window reads of function %0d took up to %0d cycles beside a hung VF, %0d alone",
                       others[i], beside[i], alone[i]));
    end
    while (tb_top.drv.reads_open != 0) @(posedge tb_top.clk);
    note($sformatf("hung function %0d retried %0d window reads, %0d answered CA", func_a, retries,
                   answered_ca));

    // GPU unit recovers
    for (int i = 0; i < 64; i++) tb_top.gpu.set_read_hang(func_a, WIN_BASE + 8 * i, 0);
    tb_top.gpu.release_hung(func_a, 20);
    tb_top.idle(500);
    window_latency(func_a, 8, beside[0], WIN_BASE + 16'h600);
  endtask

  // ==========================================================================
  // Run one case
  // ==========================================================================

  initial begin
    case_select("test_win_slow_vf");
    tb_top.start(100, 300, TIMEOUT);
    func_a = tb_top.NF > 1 ? 1 : 0;
    func_b = tb_top.NF > 2 ? 2 : 0;
    if (func_b == func_a) fail($sformatf("%s needs two VFs", case_name));

    case (case_name)
      "test_win_slow_vf":      test_win_slow_vf();
      "test_win_timeout_late": test_win_timeout_late();
      "test_win_hung_vf":      test_win_hung_vf();
      default: fail($sformatf("no case %s", case_name));
    endcase
    tb_top.finish_test();
  end

endmodule
