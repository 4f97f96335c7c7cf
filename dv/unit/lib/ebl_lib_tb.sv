// ============================================================================
// ebl_lib_tb.sv : library FIFO, find-first, arbiter and RAM checks
// ============================================================================

module ebl_lib_tb;

  localparam int RAM_W = 300;
  localparam int RAM_D = 576;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  always #1 clk = ~clk;

  // ==========================================================================
  // Devices under test
  // ==========================================================================

  logic       push;
  logic       pop;
  logic       full;
  logic       empty;
  logic [7:0] push_data;
  logic [7:0] pop_data;
  logic [2:0] count;

  ebl_sync_fifo #(
      .WIDTH(8),
      .DEPTH(4)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .count    (count)
  );

  logic [63:0] vec;
  logic        found;
  logic [ 5:0] idx;

  ebl_ffs2 #(
      .N(64)
  ) u_ffs (
      .vec  (vec),
      .found(found),
      .idx  (idx)
  );

  logic [4:0] req;
  logic       advance;
  logic [4:0] gnt;
  logic       gnt_valid;
  logic [2:0] gnt_idx;

  ebl_rr_arb #(
      .N(5)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (req),
      .advance  (advance),
      .gnt      (gnt),
      .gnt_valid(gnt_valid),
      .gnt_idx  (gnt_idx)
  );

  logic             ram_en;
  logic             ram_we;
  logic             ram_re;
  logic [      9:0] ram_addr;
  logic [      9:0] ram_raddr;
  logic [RAM_W-1:0] ram_wdata;
  logic [RAM_W-1:0] rdata_1rw;
  logic [RAM_W-1:0] rdata_1r1w;
  logic [RAM_W-1:0] ram_model  [RAM_D];

  ebl_ram_1rw #(
      .WIDTH(RAM_W),
      .DEPTH(RAM_D)
  ) u_ram_1rw (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(rdata_1rw)
  );

  ebl_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(RAM_D)
  ) u_ram_1r1w (
      .clk  (clk),
      .we   (ram_en && ram_we),
      .waddr(ram_addr),
      .wdata(ram_wdata),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(rdata_1r1w)
  );

  task automatic fail(input string what);
    errors++;
    $display("EBL_TEST_FAIL %s", what);
    $error("%s", what);
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================

  initial begin
    push      = 1'b0;
    pop       = 1'b0;
    push_data = '0;
    req       = '0;
    advance   = 1'b0;
    vec       = '0;
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_re    = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // FIFO order and full
    for (int i = 0; i < 5; i++) begin
      @(negedge clk);
      push      = 1'b1;
      push_data = 8'(i + 10);
    end
    @(negedge clk);
    push = 1'b0;
    if (!full || count != 3'd4) fail($sformatf("fifo full %0d count %0d", full, count));
    for (int i = 0; i < 4; i++) begin
      @(negedge clk);
      if (pop_data != 8'(i + 10)) fail($sformatf("fifo data %0d", pop_data));
      pop = 1'b1;
    end
    @(negedge clk);
    pop = 1'b0;
    if (!empty) fail("fifo not empty");

    // find-first against a linear search
    for (int k = 0; k < 500; k++) begin
      int expect_idx;
      vec = {$urandom, $urandom} & {$urandom, $urandom};
      @(negedge clk);
      expect_idx = -1;
      for (int b = 63; b >= 0; b--) begin
        if (vec[b]) expect_idx = b;
      end
      if (found != (expect_idx >= 0) || (expect_idx >= 0 && idx != expect_idx)) begin
        fail($sformatf("ffs %h gave %0d expected %0d", vec, idx, expect_idx));
      end
    end

    // round robin over requests 0, 2 and 4
    req     = 5'b10101;
    advance = 1'b1;
    for (int k = 0; k < 6; k++) begin
      @(negedge clk);
      if (gnt_idx != 3'((2 * (k + 1)) % 6)) fail($sformatf("arbiter grant %0d at %0d", gnt_idx, k));
    end
    advance = 1'b0;

    // RAM wrappers against a model
    for (int i = 0; i < RAM_D; i++) begin
      @(negedge clk);
      ram_en       = 1'b1;
      ram_we       = 1'b1;
      ram_addr     = 10'(i);
      ram_wdata    = {10{$urandom}};
      ram_model[i] = ram_wdata;
    end
    @(negedge clk);
    ram_en = 1'b0;
    ram_we = 1'b0;
    for (int k = 0; k < 2000; k++) begin
      int i;
      i = $urandom_range(RAM_D - 1);
      @(negedge clk);
      ram_en    = 1'b1;
      ram_addr  = 10'(i);
      ram_re    = 1'b1;
      ram_raddr = 10'(i);
      @(negedge clk);
      ram_en = 1'b0;
      ram_re = 1'b0;
      if (rdata_1rw !== ram_model[i] || rdata_1r1w !== ram_model[i]) begin
        fail($sformatf("ram row %0d", i));
      end
    end

    if (errors == 0) $display("EBL_TEST_PASS");
    $finish;
  end

  initial begin
    repeat (200000) @(posedge clk);
    $display("EBL_TEST_FAIL watchdog");
    $error("watchdog");
    $finish;
  end

endmodule
