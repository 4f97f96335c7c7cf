// ============================================================================
// ebl_mmio_msix.sv : GPU window, doorbells and MSI-X
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  int func;

  // the GPU register value in the lane that the address selects
  function automatic bit [31:0] gpu_word(int f, int offset);
    bit [63:0] value;
    value = tb_top.gpu.read_reg(f, MM_ADDR_W'(offset));
    return offset % 8 >= 4 ? value[63:32] : value[31:0];
  endfunction

  task automatic window_checks();
    bit [31:0] data;
    int        status;
    int        count;

    // a write lands at the offset with the function in AxUSER
    count = tb_top.gpu.write_log.size();
    tb_top.drv.mmio_write(func, 0, 16'h2010, 32'hA5A5_0001);
    tb_top.drv.mmio_write(func, 0, 16'hFFFC, 32'hA5A5_0002);
    tb_top.drv.sync(func);
    tb_top.drv.mmio_read(func, 0, 16'h2010, data, status);
    if (tb_top.gpu.write_log.size() != count + 2) begin
      fail($sformatf("%0d window writes reached the GPU, expected 2",
                     tb_top.gpu.write_log.size() - count));
    end else begin
      for (int i = 0; i < 2; i++) begin
        int        want_addr;
        bit [31:0] want_data;
        bit [31:0] lane;
        want_addr = i == 0 ? 16'h2010 : 16'hFFFC;
        want_data = i == 0 ? 32'hA5A5_0001 : 32'hA5A5_0002;
        if (tb_top.gpu.write_log[count + i].addr != want_addr ||
            tb_top.gpu.write_log[count + i].func != func)
          fail($sformatf("window write %0d at %h function %0d, expected %h function %0d", i,
                         tb_top.gpu.write_log[count + i].addr, tb_top.gpu.write_log[count + i].func,
                         want_addr, func));
        lane = want_addr % 8 >= 4 ? tb_top.gpu.write_log[count + i].data[63:32]
                                  : tb_top.gpu.write_log[count + i].data[31:0];
        if (lane != want_data)
          fail($sformatf("window write %0d carries %h, expected %h", i, lane, want_data));
      end
    end

    // reads return the GPU register
    for (int offset = 16'h2000; offset < 16'h2040; offset += 4) begin
      tb_top.drv.mmio_read(func, 0, offset, data, status);
      if (status != CPL_SC || data != gpu_word(func, offset))
        fail($sformatf("window read at %h: status %0d data %h, expected %h", offset, status, data,
                       gpu_word(func, offset)));
    end

    // an AXI error answers CA
    tb_top.gpu.set_error(func, 17'h3000, AXI_SLVERR);
    expect_event(func, ERR_CA_SENT);
    tb_top.drv.mmio_read(func, 0, 16'h3000, data, status);
    if (status != CPL_CA) fail($sformatf("window read with SLVERR answered status %0d", status));
  endtask

  task automatic doorbell_checks();
    int        first;
    int        forwarded;
    bit [31:0] last;
    bit [31:0] data;
    int        status;
    longint    read_at;
    longint    bell_at;

    // a flood is coalesced and its last value forwarded
    first = tb_top.gpu.write_log.size();
    for (int i = 1; i <= 300; i++) tb_top.drv.mmio_write(func, 2, 4 * 3, 32'hDB00_0000 + i);
    tb_top.drv.sync(func);
    tb_top.idle(500);
    forwarded = 0;
    last = 0;
    for (int i = first; i < tb_top.gpu.write_log.size(); i++) begin
      bit [31:0] value;
      if (tb_top.gpu.write_log[i].addr != MM_DOORBELL_BASE + 12) continue;
      if (tb_top.gpu.write_log[i].func != func)
        fail($sformatf("doorbell forwarded with AxUSER %0d", tb_top.gpu.write_log[i].func));
      value = tb_top.gpu.write_log[i].addr % 8 >= 4 ? tb_top.gpu.write_log[i].data[63:32]
                                                      : tb_top.gpu.write_log[i].data[31:0];
      if (value <= last) fail($sformatf("doorbell value %h forwarded after %h", value, last));
      last = value;
      forwarded++;
    end
    note($sformatf("300 doorbell writes forwarded as %0d", forwarded));
    if (forwarded == 0 || last != 32'hDB00_0000 + 300)
      fail($sformatf("doorbell flood forwarded %0d writes, last %h", forwarded, last));
    if (forwarded == 300) fail("doorbell flood was not coalesced");

    // a read after a doorbell waits for the doorbell write
    first = tb_top.gpu.write_log.size();
    tb_top.drv.mmio_write(func, 2, 4 * 7, 32'hCAFE_0007);
    tb_top.drv.mmio_read(func, 0, 16'h2100, data, status);
    read_at = -1;
    bell_at = -1;
    foreach (tb_top.gpu.read_log[i])
      if (tb_top.gpu.read_log[i].addr == 16'h2100 && tb_top.gpu.read_log[i].func == func)
        read_at = tb_top.gpu.read_log[i].cycle;
    for (int i = first; i < tb_top.gpu.write_log.size(); i++)
      if (tb_top.gpu.write_log[i].addr == MM_DOORBELL_BASE + 28) bell_at = tb_top.gpu.write_log[i].cycle;
    if (bell_at < 0 || read_at < 0 || bell_at >= read_at)
      fail($sformatf("read at cycle %0d did not wait for the doorbell written ahead of it (%0d)",
                     read_at, bell_at));
  endtask

  task automatic msix_checks();
    bit [VECTORS-1:0] pending;
    int               baseline;

    for (int v = 0; v < 4; v++) tb_top.drv.msix_setup(func, v, v == 2);
    tb_top.drv.sync(func);

    // unmasked vector
    baseline = tb_top.rc.msix_log.size();
    tb_top.irq.raise(func, 1);
    wait_msi(baseline + 1, "unmasked vector");

    // masked vector stays pending, then goes on unmask
    baseline = tb_top.rc.msix_log.size();
    tb_top.irq.raise(func, 2);
    tb_top.irq.wait_sent();
    tb_top.idle(2000);
    if (tb_top.rc.msix_log.size() != baseline) fail("MSI-X sent through a masked vector");
    tb_top.drv.msix_pending(func, pending);
    if (!pending[2]) fail($sformatf("pending bits %h lack the masked vector 2", pending));
    tb_top.drv.msix_mask(func, 2, 0);
    wait_msi(baseline + 1, "unmasked after pending");
    tb_top.drv.msix_pending(func, pending);
    if (pending[2]) fail($sformatf("pending bit 2 still set after the message: %h", pending));

    // function mask from the controller
    baseline = tb_top.rc.msix_log.size();
    tb_top.ctl.set_msix(func, 1, 1);
    tb_top.idle(4);
    tb_top.irq.raise(func, 3);
    tb_top.irq.wait_sent();
    tb_top.idle(2000);
    if (tb_top.rc.msix_log.size() != baseline) fail("MSI-X sent under the function mask");
    tb_top.ctl.set_msix(func, 1, 0);
    wait_msi(baseline + 1, "function mask cleared");

    // repeated requests while masked coalesce into one message
    baseline = tb_top.rc.msix_log.size();
    tb_top.drv.msix_mask(func, 0, 1);
    tb_top.drv.sync(func);
    repeat (5) tb_top.irq.raise(func, 0);
    tb_top.irq.wait_sent();
    tb_top.idle(500);
    tb_top.drv.msix_mask(func, 0, 0);
    wait_msi(baseline + 1, "coalesced");
    tb_top.idle(1000);
    if (tb_top.rc.msix_log.size() != baseline + 1)
      fail($sformatf("%0d messages for five coalesced requests", tb_top.rc.msix_log.size() - baseline));
  endtask

  task automatic wait_msi(int count, string what);
    longint start;
    start = cycle;
    while (tb_top.rc.msix_log.size() < count) begin
      @(posedge tb_top.clk);
      if (cycle - start > 20000) begin
        fail($sformatf("no MSI-X message (%s)", what));
        return;
      end
    end
  endtask

  initial begin
    tb_top.test_name = "mmio_msix";
    tb_top.start();
    func = tb_top.NF > 1 ? 1 : 0;
    window_checks();
    doorbell_checks();
    msix_checks();
    tb_top.finish_test();
  end

endmodule
