// ============================================================================
// ebl_cpl_buf_tb_small.sv : small build of the buffer testbench
// ============================================================================

module ebl_cpl_buf_tb_small;
  ebl_cpl_buf_tb #(
      .NUM_TAGS   (128),
      .RDBUF_BYTES(32768)
  ) u_tb ();
endmodule
