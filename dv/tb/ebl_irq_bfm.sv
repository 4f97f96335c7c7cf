// ============================================================================
// ebl_irq_bfm.sv : GPU interrupt source
// ============================================================================

module ebl_irq_bfm
  import ebl_pkg::*;
  import ebl_ref_pkg::*;
(
  input  logic              clk,
  input  logic              rst_n,
  output logic              irq_valid,
  input  logic              irq_ready,
  output logic [FUNC_W-1:0] irq_func,
  output logic [VEC_W-1:0]  irq_vector
);

  typedef struct {
    int     func;
    int     vector;
    longint cycle;
  } raise_t;

  raise_t queue[$];
  raise_t taken[$];
  bit     busy;

  function automatic void raise(int func, int vector);
    raise_t item;
    item.func   = func;
    item.vector = vector;
    queue.push_back(item);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (irq_ready) fail("irq_ready high in reset");
      irq_valid <= 1'b0;
    end else begin
      if (irq_valid && irq_ready) begin
        raise_t item;
        item = queue.pop_front();
        item.cycle = cycle;
        taken.push_back(item);
        take_irq(item.func, item.vector);
      end
      if (queue.size() != 0 && (irq_valid && !irq_ready || $urandom_range(99, 0) < 70)) begin
        irq_valid  <= 1'b1;
        irq_func   <= FUNC_W'(queue[0].func);
        irq_vector <= VEC_W'(queue[0].vector);
      end else begin
        irq_valid <= 1'b0;
      end
    end
  end

  task automatic wait_sent(longint limit = 100000);
    longint start;
    start = cycle;
    while (queue.size() != 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail("interrupt request not taken");
        return;
      end
    end
  endtask

endmodule
