// ============================================================================
// ebl_smoke.sv : reset, identity registers, readback and UR
// ============================================================================

module ebl_test;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;

  int NF;

  task automatic expect_status(int func, int bar, int offset, int want, string what);
    bit [31:0] data;
    int        status;
    tb_top.drv.mmio_read(func, bar, offset, data, status);
    if (status != want)
      fail($sformatf("%s: function %0d BAR%0d offset %h answered status %0d, expected %0d", what,
                     func, bar, offset, status, want));
  endtask

  initial begin
    bit [31:0] data;
    int        funcs[$];

    NF = tb_top.NF;
    tb_top.test_name = "smoke";
    tb_top.start();

    // identity of the PF, a VF and the last VF
    funcs = '{0};
    if (NF > 1) funcs.push_back(1);
    if (NF > 2) funcs.push_back(NF - 1);
    foreach (funcs[i]) begin
      tb_top.drv.reg_read(funcs[i], REG_FUNC_ID, data);
      if (data != {16'(VERSION), 2'b00, 6'(NF - 1), 2'b00, 6'(funcs[i])})
        fail($sformatf("REG_FUNC_ID of function %0d reads %h", funcs[i], data));
      note($sformatf("REG_FUNC_ID of function %0d = %h", funcs[i], data));
    end

    // write and read back, per function and PF global
    foreach (funcs[i]) begin
      tb_top.drv.reg_write(funcs[i], REG_PASID_BASE_LO, 32'h0012_3000 + (funcs[i] << 12));
      tb_top.drv.reg_read(funcs[i], REG_PASID_BASE_LO, data);
      if (data != 32'h0012_3000 + (funcs[i] << 12))
        fail($sformatf("REG_PASID_BASE_LO of function %0d reads %h after write", funcs[i], data));
    end
    tb_top.drv.reg_read(0, REG_CPL_TIMEOUT, data);
    if (data != CPL_TIMEOUT_RESET)
      fail($sformatf("REG_CPL_TIMEOUT resets to %h, expected %h", data, CPL_TIMEOUT_RESET));
    tb_top.drv.reg_write(0, REG_CPL_TIMEOUT, 32'h0000_8000);
    tb_top.drv.reg_read(0, REG_CPL_TIMEOUT, data);
    if (data != 32'h0000_8000) fail($sformatf("REG_CPL_TIMEOUT reads %h after write", data));

    // one function never sees another's register
    if (NF > 2) begin
      tb_top.drv.reg_read(2, REG_PASID_BASE_LO, data);
      if (data != 32'h0) fail($sformatf("function 2 sees PASID base %h written by others", data));
    end

    // unmapped offsets answer UR and are logged
    expect_event(0, ERR_UR_REQUEST);
    expect_status(0, 0, 16'h0400, CPL_UR, "unmapped register");
    if (NF > 1) begin
      expect_event(1, ERR_UR_REQUEST);
      expect_status(1, 0, int'(REG_CPL_TIMEOUT), CPL_UR, "PF global from a VF");
      expect_event(1, ERR_UR_REQUEST);
      expect_status(1, 2, 16'h0100, CPL_UR, "BAR2 past the doorbells");
      expect_event(1, ERR_UNMAPPED_WR);
      tb_top.drv.mmio_write(1, 0, 16'h0400, 32'h5555_5555);
      tb_top.drv.sync(1);
    end
    if (NF < MAX_FUNCS) begin
      expect_event(0, ERR_UR_REQUEST);
      expect_status(NF, 0, int'(REG_FUNC_ID), CPL_UR, "function above NUM_VFS");
    end

    tb_top.finish_test();
  end

endmodule
