// ============================================================================
// ebl_dma_regs.sv : DMA registers, quotas, deadline and quarantine ticks
// ============================================================================

module ebl_dma_regs
  import ebl_pkg::*;
  import ebl_dma_pkg::*;
#(
    parameter int NF       = 33,
    parameter int NUM_TAGS = 512,
    parameter int BLK_NUM  = 2048
) (
    input logic clk,
    input logic rst_n,

    // register bus
    input  logic                  req_valid,
    output logic                  req_ready,
    input  logic                  req_write,
    input  logic [    FUNC_W-1:0] req_func,
    input  logic [REG_ADDR_W-1:0] req_addr,
    input  logic [     REG_W-1:0] req_wdata,
    input  logic [      BE_W-1:0] req_be,
    output logic                  rsp_valid,
    output logic [     REG_W-1:0] rsp_rdata,
    output logic                  rsp_err,

    // per-function status words
    input logic [NF-1:0][STATUS_W-1:0] status,

    // quotas, clamped
    output logic [NF-1:0][DESC_COUNT_W-1:0] desc_quota,
    output logic [NF-1:0][       TAG_W-1:0] tag_quota,
    output logic [NF-1:0][ BLK_COUNT_W-1:0] blk_quota,
    output logic [NF-1:0][LINE_COUNT_W-1:0] wline_quota,
    output logic                            quota_write,

    // deadline and quarantine ticks
    output logic [TICK_CNT_W-1:0] tick_count,
    output logic                  tick_step,
    output logic [TICK_CNT_W-1:0] quar_count,
    output logic                  reset_quar
);

  localparam int FIDX_W = (NF > 1) ? $clog2(NF) : 1;

  // Function numbers past the last function read entry 0.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FIDX_W-1:0] fi(input logic [FUNC_W-1:0] f);
    return ({1'b0, f} < (FUNC_W + 1)'(NF)) ? FIDX_W'(f) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Limits and reset values
  // ==========================================================================

  localparam int DESC_MIN  = 1;
  localparam int DESC_MAX  = DESC_NUM;
  localparam int TAG_MIN   = BURST_MAX_TAGS;
  localparam int TAG_MAX   = NUM_TAGS;
  localparam int BLK_MIN   = BURST_MAX_BLKS;
  localparam int BLK_MAX   = BLK_NUM;
  localparam int WLINE_MIN = BURST_MAX_TAGS;
  localparam int WLINE_MAX = WLINES;

  localparam int DESC_RST  = DESC_NUM / 4;
  localparam int TAG_RST   = NUM_TAGS / 4;
  localparam int BLK_RST   = BLK_NUM / 4;
  localparam int WLINE_RST = WLINES / 4;

  localparam int TICK_SHIFT   = 3;
  localparam int PERIOD_W     = REG_W - TICK_SHIFT;
  localparam int TAG_FIELD_W  = 10;
  localparam int BLK_FIELD_W  = 12;
  localparam int DESC_FIELD_W = 9;
  localparam int LINE_FIELD_W = 9;

  logic quar_tick;
  localparam int QCOUNT_W = 5;

  typedef enum logic [2:0] {
    SEL_NONE,
    SEL_STATUS,
    SEL_TIMEOUT,
    SEL_TAG,
    SEL_BLK,
    SEL_DESC,
    SEL_WLINE
  } reg_sel_e;

  function automatic logic [REG_W-1:0] clamp(input logic [REG_W-1:0] value, input int lo,
                                             input int hi);
    if (value < REG_W'(lo)) begin
      return REG_W'(lo);
    end
    if (value > REG_W'(hi)) begin
      return REG_W'(hi);
    end
    return value;
  endfunction

  // ==========================================================================
  // Decode
  // ==========================================================================

  reg_sel_e              sel;
  logic     [FUNC_W-1:0] index;
  logic                  index_ok;
  logic                  is_pf;

  assign is_pf    = (req_func == '0);
  assign index    = req_addr[7:2];
  assign index_ok = (int'(index) < NF) && (req_addr[1:0] == 2'b00);

  always_comb begin
    sel = SEL_NONE;
    if (req_addr == REG_DMA_STATUS && int'(req_func) < NF) begin
      sel = SEL_STATUS;
    end else if (is_pf && req_addr == REG_CPL_TIMEOUT) begin
      sel = SEL_TIMEOUT;
    end else if (is_pf && index_ok) begin
      unique case (req_addr[REG_ADDR_W-1:8])
        REG_TAG_QUOTA[REG_ADDR_W-1:8]:   sel = SEL_TAG;
        REG_BLK_QUOTA[REG_ADDR_W-1:8]:   sel = SEL_BLK;
        REG_DESC_QUOTA[REG_ADDR_W-1:8]:  sel = SEL_DESC;
        REG_WLINE_QUOTA[REG_ADDR_W-1:8]: sel = SEL_WLINE;
        default:                         sel = SEL_NONE;
      endcase
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic [REG_W-1:0] timeout;
  logic [REG_W-1:0] timeout_next;
  logic [REG_W-1:0] old_value;
  logic [REG_W-1:0] new_value;
  logic             do_write;

  assign req_ready = 1'b1;
  assign timeout_next = (new_value < CPL_TIMEOUT_MIN) ? CPL_TIMEOUT_MIN : {new_value[REG_W-1:TICK_SHIFT], TICK_SHIFT'(0)};
  assign do_write = req_valid && req_write;

  always_comb begin
    old_value = '0;
    unique case (sel)
      SEL_STATUS:  old_value = status[fi(req_func)];
      SEL_TIMEOUT: old_value = timeout;
      SEL_TAG:     old_value = REG_W'(tag_quota[fi(index)]);
      SEL_BLK:     old_value = REG_W'(blk_quota[fi(index)]);
      SEL_DESC:    old_value = REG_W'(desc_quota[fi(index)]);
      SEL_WLINE:   old_value = REG_W'(wline_quota[fi(index)]);
      default:     old_value = '0;
    endcase
  end

  always_comb begin
    for (int b = 0; b < BE_W; b++) begin
      new_value[8*b+:8] = req_be[b] ? req_wdata[8*b+:8] : old_value[8*b+:8];
    end
  end

  // quotas clamp their field only, so reserved bits and disabled lanes never
  // reach the compare
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout     <= CPL_TIMEOUT_RESET;
      quota_write <= 1'b0;
      for (int f = 0; f < NF; f++) begin
        desc_quota[f]  <= DESC_COUNT_W'(DESC_RST);
        tag_quota[f]   <= TAG_W'(TAG_RST);
        blk_quota[f]   <= BLK_COUNT_W'(BLK_RST);
        wline_quota[f] <= LINE_COUNT_W'(WLINE_RST);
      end
    end else begin
      quota_write <= 1'b0;
      if (do_write) begin
        unique case (sel)
          SEL_TIMEOUT: begin
            timeout <= timeout_next;
          end
          SEL_TAG: begin
            tag_quota[fi(index)] <= TAG_W'(clamp(REG_W'(new_value[TAG_FIELD_W-1:0]), TAG_MIN, TAG_MAX));
            quota_write <= 1'b1;
          end
          SEL_BLK: begin
            blk_quota[fi(index)] <= BLK_COUNT_W'(clamp(REG_W'(new_value[BLK_FIELD_W-1:0]), BLK_MIN, BLK_MAX));
            quota_write <= 1'b1;
          end
          SEL_DESC: begin
            desc_quota[fi(index)] <= DESC_COUNT_W'(clamp(REG_W'(new_value[DESC_FIELD_W-1:0]), DESC_MIN, DESC_MAX));
            quota_write <= 1'b1;
          end
          SEL_WLINE: begin
            wline_quota[fi(index)] <= LINE_COUNT_W'(clamp(REG_W'(new_value[LINE_FIELD_W-1:0]), WLINE_MIN, WLINE_MAX));
            quota_write <= 1'b1;
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Registered response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp_rdata <= '0;
      rsp_err   <= 1'b0;
    end else begin
      rsp_valid <= req_valid;
      rsp_rdata <= req_write ? '0 : old_value;
      rsp_err   <= req_valid && (sel == SEL_NONE);
    end
  end

  // ==========================================================================
  // Tick divider
  // ==========================================================================

  // The divider restarts on every write of the timeout, so the tick period
  // always matches the value last programmed. The step is high in the cycle
  // after the count moved.
  logic [PERIOD_W-1:0] period;
  logic [PERIOD_W-1:0] divider;
  logic                restart;

  assign period  = timeout[REG_W-1:TICK_SHIFT];
  assign restart = do_write && (sel == SEL_TIMEOUT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      divider    <= CPL_TIMEOUT_RESET[REG_W-1:TICK_SHIFT] - 1'b1;
      tick_step  <= 1'b0;
      tick_count <= '0;
    end else begin
      tick_step <= 1'b0;
      if (restart) begin
        divider <= '1;
      end else if (divider == '1) begin
        divider <= period - 1'b1;
      end else if (divider == '0) begin
        divider    <= period - 1'b1;
        tick_step  <= 1'b1;
        tick_count <= tick_count + 1'b1;
      end else begin
        divider <= divider - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Quarantine tick
  // ==========================================================================

  // The quarantine period follows a raised timeout at once but keeps its
  // value for 17 of its own ticks after a write that lowers the timeout, so
  // a tag issued under the old value is never timed with the shorter one.
  // The tick under way when the hold ends restarts with the new period.
  // During the reset quarantine no read has been issued since the reset, so
  // a write there sets the period at once, lower or higher.
  logic [PERIOD_W-1:0] quar_period;
  logic [PERIOD_W-1:0] quar_divider;
  logic [PERIOD_W-1:0] period_next;
  logic [QCOUNT_W-1:0] hold_ticks;
  logic                hold;

  assign period_next = timeout_next[REG_W-1:TICK_SHIFT];
  assign hold = (hold_ticks < QCOUNT_W'(QUAR_TICKS));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quar_period  <= CPL_TIMEOUT_RESET[REG_W-1:TICK_SHIFT];
      quar_divider <= CPL_TIMEOUT_RESET[REG_W-1:TICK_SHIFT] - 1'b1;
      quar_tick    <= 1'b0;
      quar_count   <= '0;
      hold_ticks   <= QCOUNT_W'(QUAR_TICKS);
    end else begin
      quar_tick <= 1'b0;
      if (restart) begin
        quar_divider <= '1;
      end else if (!hold && quar_period != period) begin
        quar_divider <= period - 1'b1;
      end else if (quar_divider == '1) begin
        quar_divider <= quar_period - 1'b1;
      end else if (quar_divider == '0) begin
        quar_divider <= quar_period - 1'b1;
        quar_tick    <= 1'b1;
        quar_count   <= quar_count + 1'b1;
      end else begin
        quar_divider <= quar_divider - 1'b1;
      end

      if (restart && reset_quar) begin
        quar_period <= period_next;
      end else if (restart) begin
        hold_ticks <= '0;
        if (period_next > quar_period) begin
          quar_period <= period_next;
        end
      end else if (quar_tick && hold) begin
        hold_ticks <= hold_ticks + 1'b1;
      end else if (!hold) begin
        quar_period <= period;
      end
    end
  end

  // ==========================================================================
  // Reset quarantine
  // ==========================================================================

  // A timeout write restarts the count with the divider, in ticks of the
  // written value.
  logic [QCOUNT_W-1:0] quar_ticks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quar_ticks <= '0;
    end else if (restart && reset_quar) begin
      quar_ticks <= '0;
    end else if (quar_tick && reset_quar) begin
      quar_ticks <= quar_ticks + 1'b1;
    end
  end

  assign reset_quar = (quar_ticks < QCOUNT_W'(QUAR_TICKS));

endmodule
