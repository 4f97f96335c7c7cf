// ============================================================================
// ebl_closure_common.svh : bookkeeping and MMIO helpers of the closure tests
// ============================================================================

  localparam bit [31:0] GUARD      = 32'h0BAD_0000;
  localparam bit [31:0] KEEP       = 32'h0004_7000;
  localparam int        EVENT_WAIT = 2000;
  localparam bit [31:0] TIMEOUT    = 32'h0000_4000;

  int func;

  `include "ebl_case_common.svh"

  // ==========================================================================
  // Events and case start
  // ==========================================================================

  // every event asked for so far has arrived
  task automatic wait_events(string what);
    longint begun;
    begun = cycle;
    while (wanted_events.size() != 0 && cycle - begun < EVENT_WAIT) @(posedge tb_top.clk);
    foreach (wanted_events[i])
      fail($sformatf("%s: no event of code %0d for function %0d", what, wanted_events[i].code,
                     wanted_events[i].func));
    wanted_events.delete();
  endtask

  // function an event of a host request is logged against
  function automatic int logged_func(int f);
    return f < tb_top.NF ? f : 0;
  endfunction

  // case from +case, testbench started and guard registers set
  task automatic start_case(string first_case);
    case_select(first_case);
    tb_top.start(20, 120, TIMEOUT);
    func = tb_top.NF > 1 ? 1 : 0;
    guard_set(func);
    guard_set(0);
  endtask

  // ==========================================================================
  // Request helpers
  // ==========================================================================

  task automatic read_expect(int f, int bar, int offset, int bytes, int want, string what);
    bit [31:0] data;
    int        status;
    if (want == CPL_UR) expect_event(logged_func(f), ERR_UR_REQUEST);
    if (want == CPL_CA) expect_event(logged_func(f), ERR_CA_SENT);
    tb_top.drv.mmio_read(f, bar, offset, data, status, bytes);
    if (status != want)
      fail($sformatf("%s: function %0d BAR%0d offset %h, %0d bytes, answered status %0d, expected %0d",
                     what, f, bar, offset, bytes, status, want));
  endtask

  task automatic read_value(int f, int bar, int offset, bit [31:0] want, string what);
    bit [31:0] data;
    int        status;
    tb_top.drv.mmio_read(f, bar, offset, data, status);
    if (status != CPL_SC || data !== want)
      fail($sformatf("%s: function %0d BAR%0d offset %h reads %h status %0d, expected %h", what, f,
                     bar, offset, data, status, want));
  endtask

  // a posted request that is dropped and logged with its header
  task automatic drop_logged(ebl_tlp tlp, int code);
    expect_event_hdr(logged_func(tlp.func), code, tlp.pack());
    tb_top.drv.send(tlp);
  endtask

  // MWr to the guard register, which must keep its value
  task automatic guard_check(int f, string what);
    bit [31:0] data;
    tb_top.drv.reg_read(f, REG_PASID_BASE_LO, data);
    if (data != KEEP) fail($sformatf("%s: PASID_BASE_LO of function %0d reads %h", what, f, data));
  endtask

  task automatic guard_set(int f);
    tb_top.drv.reg_write(f, REG_PASID_BASE_LO, KEEP);
    tb_top.drv.sync(f);
  endtask
