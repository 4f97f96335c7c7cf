// ============================================================================
// ebl_inval_chk.sv : invalidation unit assertions
// ============================================================================

module ebl_inval_chk
  import ebl_pkg::*;
#(
    parameter int NF           = 33,
    parameter int IDX_W        = 12,
    // Same values as the unit
    parameter int EPOCH_SETTLE = 4,
    parameter int GNT_LATENCY  = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [NF-1:0] quiesce,
    input logic [NF-1:0] bme,
    input logic [NF-1:0] flr_ack,

    // register bus
    input logic                  reg_req_valid,
    input logic                  reg_req_ready,
    input logic                  reg_req_write,
    input logic [    FUNC_W-1:0] reg_req_func,
    input logic [REG_ADDR_W-1:0] reg_req_addr,
    input logic [      DW_W-1:0] reg_req_wdata,
    input logic [      BE_W-1:0] reg_req_be,
    input logic                  reg_rsp_valid,
    input logic [      DW_W-1:0] reg_rsp_rdata,

    // command ring state
    input logic [NF-1:0][IDX_W-1:0] cmd_mask,
    input logic [NF-1:0][IDX_W-1:0] cmd_tail,

    // internal tags
    input logic              itag_req_valid,
    input logic [FUNC_W-1:0] itag_req_func,
    input logic              itag_prefetch,
    input logic [  PA_W-1:0] itag_req_addr,
    input logic              itag_gnt,
    input logic [ TAG_W-1:0] itag_gnt_tag,
    input logic              itag_drop_valid,
    input logic [ TAG_W-1:0] itag_drop_tag,
    input logic [    NF-1:0] itag_func_full,
    input logic              icpl_valid,
    input logic [ TAG_W-1:0] icpl_tag,

    // internal tags due
    input logic [int_pool(NF)-1:0] itag_due,

    // ring reads
    input logic [      NF-1:0] ring_rdy,
    input logic                ring_gnt,
    input logic [  FUNC_W-1:0] ring_gnt_func,
    input logic                ring_req_valid,
    input logic                ring_req_ready,
    input logic [  FUNC_W-1:0] ring_req_func,
    input logic [    PA_W-1:0] ring_req_addr,
    input logic [   TAG_W-1:0] ring_req_tag,
    input logic [COOKIE_W-1:0] ring_req_cookie,

    // posted writes
    input logic [      NF-1:0] wr_rdy,
    input logic                wr_gnt,
    input logic [  FUNC_W-1:0] wr_gnt_func,
    input logic                wr_req_valid,
    input logic                wr_req_ready,
    input logic [  FUNC_W-1:0] wr_req_func,
    input logic [    PA_W-1:0] wr_req_addr,
    input logic [   LEN_W-1:0] wr_req_len,
    input logic [COOKIE_W-1:0] wr_req_cookie,
    input logic                wr_data_valid,
    input logic                wr_data_ready,

    // invalidation and fence
    input logic              inv_valid,
    input logic [FUNC_W-1:0] inv_func,
    input logic [    NF-1:0] inv_epoch,
    input logic [    NF-1:0] noncur_idle,

    // interrupts and faults
    input logic              irq_valid,
    input logic              irq_ready,
    input logic [FUNC_W-1:0] irq_func,
    input logic [ VEC_W-1:0] irq_vector,
    input logic              fault_ready,

    // execution state
    input logic                           read_valid,
    input logic [$clog2(NF>1?NF : 2)-1:0] read_func,
    input logic                           select_valid,
    input logic [$clog2(NF>1?NF : 2)-1:0] select_func,
    input logic                           decode_valid,
    input logic [$clog2(NF>1?NF : 2)-1:0] decode_func,
    input logic [                 NF-1:0] wait_ready,
    input logic [                 NF-1:0] wait_sent,
    input logic                           wait_valid,
    input logic [             FUNC_W-1:0] wait_func,
    input logic [                 NF-1:0] wait_end,

    // fault ring state
    input logic                                      take_valid,
    input logic [$clog2(NF>1?NF : 2)-1:0]            take_func,
    input logic [                 NF-1:0]            flt_enable,
    input logic [                 NF-1:0][IDX_W-1:0] flt_mask,
    input logic [                 NF-1:0][IDX_W-1:0] flt_head,
    input logic [                 NF-1:0][IDX_W-1:0] flt_tail,
    input logic [                 NF-1:0]            flt_advance,
    input logic [                 NF-1:0]            flt_inflight,

    // queues
    input logic send_push,
    input logic send_full,
    input logic send_pop,
    input logic send_empty,
    input logic out_push,
    input logic out_full,
    input logic out_pop,
    input logic out_empty,
    input logic [3:0] irq_queued,

    // writes withdrawn at a BME fall
    input logic [NF-1:0] wait_lost,
    input logic [NF-1:0] wait_advance,
    input logic [NF-1:0] flt_lost,
    input logic [NF-1:0] flt_pop
);

  localparam int TAG_SLOTS  = int_pool(NF);
  localparam int TAG_SLOT_W = $clog2(TAG_SLOTS);
  localparam int SINCE_W    = 4;

  function automatic logic bit_of(input logic [NF-1:0] vec, input logic [FUNC_W-1:0] idx);
    logic value;
    value = 1'b0;
    for (int f = 0; f < NF; f++) begin
      if (idx == FUNC_W'(f)) begin
        value = vec[f];
      end
    end
    return value;
  endfunction

  // ==========================================================================
  // Fence
  // ==========================================================================

  // trusted_idle is set by a sample of noncur_idle taken at least
  // EPOCH_SETTLE cycles after the last flip. The flag stays valid until the
  // next flip because the idle flag cannot fall without one.
  logic [NF-1:0][SINCE_W-1:0] since_flip;
  logic [NF-1:0]              trusted_idle;
  logic [NF-1:0]              flip;

  always_comb begin
    for (int f = 0; f < NF; f++) begin
      flip[f] = inv_valid && (inv_func == FUNC_W'(f));
    end
  end

  always_ff @(posedge clk) begin
    for (int f = 0; f < NF; f++) begin
      if (!rst_n) begin
        since_flip[f]   <= '1;
        trusted_idle[f] <= 1'b0;
      end else if (flip[f]) begin
        since_flip[f]   <= '0;
        trusted_idle[f] <= 1'b0;
      end else begin
        if (since_flip[f] != '1) begin
          since_flip[f] <= since_flip[f] + 1'b1;
        end
        if ((int'(since_flip[f]) + 1 >= EPOCH_SETTLE) && noncur_idle[f]) begin
          trusted_idle[f] <= 1'b1;
        end
      end
    end
  end

  a_flip_settled :
  assert property (@(posedge clk) disable iff (!rst_n) inv_valid
      |-> bit_of(trusted_idle, inv_func));

  a_wait_settled :
  assert property (@(posedge clk) disable iff (!rst_n) wait_valid
      |-> bit_of(trusted_idle, wait_func));

  // The idle flag that lets an invalidation or a WAIT go was sampled two
  // cycles earlier, at least EPOCH_SETTLE cycles after the last flip, with no
  // flip since. The fence_trusted property of the ebl_xfence_inv proof holds
  // the same rule.
  logic [NF-1:0] idle_sample;
  logic [NF-1:0] idle_sample_q1;
  logic [NF-1:0] idle_sample_q2;
  logic [NF-1:0] flip_q;
  logic [NF-1:0] wait_out;

  always_comb begin
    for (int f = 0; f < NF; f++) begin
      idle_sample[f] = noncur_idle[f] && !flip[f] && (int'(since_flip[f]) + 1 >= EPOCH_SETTLE);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_sample_q1 <= '0;
      idle_sample_q2 <= '0;
      flip_q         <= '0;
    end else begin
      idle_sample_q1 <= idle_sample;
      idle_sample_q2 <= idle_sample_q1;
      flip_q         <= flip;
    end
  end

  a_flip_sampled :
  assert property (@(posedge clk) disable iff (!rst_n) inv_valid
      |-> bit_of(idle_sample_q2 & ~flip_q, inv_func));

  a_wait_sampled :
  assert property (@(posedge clk) disable iff (!rst_n) wait_valid
      |-> bit_of(idle_sample_q2 & ~flip_q, wait_func));

  // A WAIT ends only after it was issued, which keeps one command in
  // execution per function.
  always_ff @(posedge clk) begin
    for (int f = 0; f < NF; f++) begin
      if (!rst_n) begin
        wait_out[f] <= 1'b0;
      end else if (wait_valid && wait_func == FUNC_W'(f)) begin
        wait_out[f] <= 1'b1;
      end else if (wait_end[f]) begin
        wait_out[f] <= 1'b0;
      end
    end
  end

  a_wait_end_issued :
  assert property (@(posedge clk) disable iff (!rst_n) (wait_end & ~wait_out) == '0);

  a_epoch_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 inv_epoch == ($past(inv_epoch) ^ $past(flip)));

  // ==========================================================================
  // One command in execution per function
  // ==========================================================================

  logic [NF-1:0][2:0] in_execution;

  always_comb begin
    for (int f = 0; f < NF; f++) begin
      in_execution[f] = 3'(read_valid && (int'(read_func) == f))
          + 3'(select_valid && (int'(select_func) == f))
          + 3'(decode_valid && (int'(decode_func) == f))
          + 3'(wait_ready[f]) + 3'(wait_sent[f]);
    end
  end

  for (genvar f = 0; f < NF; f++) begin : g_func
    a_one_command :
    assert property (@(posedge clk) disable iff (!rst_n) in_execution[f] <= 3'd1);

    a_ack_needs_quiesce :
    assert property (@(posedge clk) disable iff (!rst_n) flr_ack[f] |-> quiesce[f]);

    a_ring_rdy_allowed :
    assert property (@(posedge clk) disable iff (!rst_n) ring_rdy[f] |-> bme[f] && !quiesce[f]);

    a_wr_rdy_allowed :
    assert property (@(posedge clk) disable iff (!rst_n) wr_rdy[f] |-> bme[f] && !quiesce[f]);

    a_tail_after_write :
    assert property (@(posedge clk) disable iff (!rst_n) flt_advance[f] |-> $past(flt_inflight[f]));

    // A withdrawn WAIT status write does not advance the ring, and a
    // withdrawn record stays at the head of its queue.
    a_wait_lost_held :
    assert property (@(posedge clk) disable iff (!rst_n) wait_lost[f] |=> !wait_advance[f]);

    a_record_lost_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      flt_lost[f] |-> !flt_advance[f] && !flt_pop[f]);
  end

  // ==========================================================================
  // Fault ring
  // ==========================================================================

  logic [FUNC_W-1:0] take_id;
  logic [ IDX_W-1:0] take_tail;
  logic [ IDX_W-1:0] take_head;
  logic [ IDX_W-1:0] take_mask;
  logic              take_enable;

  always_comb begin
    take_id     = FUNC_W'(take_func);
    take_tail   = '0;
    take_head   = '0;
    take_mask   = '0;
    take_enable = 1'b0;
    for (int f = 0; f < NF; f++) begin
      if (take_id == FUNC_W'(f)) begin
        take_tail   = flt_tail[f];
        take_head   = flt_head[f];
        take_mask   = flt_mask[f];
        take_enable = flt_enable[f];
      end
    end
  end

  // Record only into free slot
  a_flt_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid |-> take_enable && (((take_tail + 1'b1) & take_mask) != take_head));

  // ==========================================================================
  // Internal tags
  // ==========================================================================

  logic [TAG_SLOTS-1:0][FUNC_W-1:0] tag_func;
  logic [   FUNC_W-1:0]             pending_func;
  logic [       NF-1:0][       1:0] owned_count;
  logic [       NF-1:0]             owns_tag;
  logic [       NF-1:0]             acked_with_tag;

  // Request being answered
  always_ff @(posedge clk) begin
    if (itag_req_valid) begin
      pending_func <= itag_req_func;
    end
  end

  ebl_itag_hold_chk #(
      .NF(NF)
  ) u_tag_hold (
      .clk       (clk),
      .rst_n     (rst_n),
      .gnt       (itag_gnt),
      .gnt_tag   (itag_gnt_tag),
      .drop_valid(itag_drop_valid),
      .drop_tag  (itag_drop_tag),
      .due       (itag_due),
      .cpl_valid (icpl_valid),
      .cpl_tag   (icpl_tag)
  );

  always_ff @(posedge clk) begin
    if (rst_n && itag_gnt) begin
      tag_func[itag_gnt_tag[TAG_SLOT_W-1:0]] <= itag_req_valid ? itag_req_func : pending_func;
    end
  end

  always_comb begin
    for (int f = 0; f < NF; f++) begin
      owned_count[f]    = '0;
      acked_with_tag[f] = 1'b0;
      for (int t = 0; t < TAG_SLOTS; t++) begin
        if (u_tag_hold.held[t] && (tag_func[t] == FUNC_W'(f))) begin
          owned_count[f]    = owned_count[f] + 2'(owned_count[f] != 2'd3);
          acked_with_tag[f] = flr_ack[f];
        end
      end
      owns_tag[f] = owned_count[f] != '0;
    end
  end

  // Internal tags above DMA range
  a_gnt_internal :
  assert property (@(posedge clk) disable iff (!rst_n) itag_gnt |-> itag_gnt_tag >= TAG_W'(128));

  // Grant latency
  logic [2:0] req_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_age <= '1;
    end else if (itag_req_valid) begin
      req_age <= '0;
    end else if (req_age != '1) begin
      req_age <= req_age + 1'b1;
    end
  end

  a_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      itag_gnt |-> itag_req_valid || (int'(req_age) < GNT_LATENCY));

  // Ring read owns its tag
  a_ring_gnt_owned :
  assert property (@(posedge clk) disable iff (!rst_n) ring_gnt
      |-> bit_of(owns_tag, ring_gnt_func));

  a_read_tag_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_req_valid |-> u_tag_hold.held[ring_req_tag[TAG_SLOT_W-1:0]]);

  // Ring reads are demand reads, held to the tag cap only.
  a_req_demand :
  assert property (@(posedge clk) disable iff (!rst_n) itag_req_valid |-> !itag_prefetch);

  a_req_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) itag_req_valid
      |-> !bit_of(itag_func_full, itag_req_func));

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      itag_req_valid && !itag_gnt ##1 itag_req_valid
      |-> $stable(itag_req_func) && $stable(itag_req_addr));

  a_line_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      itag_req_valid |-> itag_req_addr[BLK_SHIFT-1:0] == '0);

  for (genvar f = 0; f < NF; f++) begin : g_tags
    a_one_tag :
    assert property (@(posedge clk) disable iff (!rst_n) owned_count[f] <= 2'd1);

    // Tags settled before reset acknowledge
    a_ack_without_tag :
    assert property (@(posedge clk) disable iff (!rst_n) !acked_with_tag[f]);
  end

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_ring_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_req_valid && !ring_req_ready |=> ring_req_valid && $stable(ring_req_func)
      && $stable(ring_req_addr) && $stable(ring_req_tag) && $stable(ring_req_cookie));

  a_wr_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(wr_req_func)
      && $stable(wr_req_addr) && $stable(wr_req_len) && $stable(wr_req_cookie));

  a_wr_data_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_data_valid && !wr_data_ready |=> wr_data_valid);

  a_irq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_valid && !irq_ready |=> irq_valid && $stable(irq_func) && $stable(irq_vector));

  a_ring_gnt_rdy :
  assert property (@(posedge clk) disable iff (!rst_n) ring_gnt
      |-> bit_of(ring_rdy, ring_gnt_func));

  a_wr_gnt_rdy :
  assert property (@(posedge clk) disable iff (!rst_n) wr_gnt |-> bit_of(wr_rdy, wr_gnt_func));

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !reg_req_ready);

  a_fault_not_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !fault_ready);

  // ==========================================================================
  // Register bus
  // ==========================================================================

  localparam int READ_LATENCY = 3;
  localparam int CHK_FIDX_W   = $clog2(NF > 1 ? NF : 2);

  logic                  reg_take;
  logic                  reg_read_open;
  logic                  reg_read_wait;
  logic [    FUNC_W-1:0] reg_read_func;
  logic [REG_ADDR_W-1:0] reg_read_addr;
  logic [     IDX_W-1:0] tail_seen;
  logic                  tail_valid;
  logic                  tail_check;
  logic [    FUNC_W-1:0] tail_func;
  logic [    FUNC_W-1:0] tail_check_func;
  logic [     IDX_W-1:0] tail_data;
  logic [     IDX_W-1:0] tail_expect;

  assign reg_take = reg_req_valid && reg_req_ready;
  assign reg_read_wait = reg_read_open && !reg_rsp_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_read_open <= 1'b0;
    end else if (reg_take && !reg_req_write) begin
      reg_read_open <= 1'b1;
    end else if (reg_rsp_valid) begin
      reg_read_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (reg_take && !reg_req_write) begin
      reg_read_func <= reg_req_func;
      reg_read_addr <= reg_req_addr;
    end
  end

  a_reg_write_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_take && reg_req_write |=> reg_rsp_valid);

  a_reg_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_take && !reg_req_write |=> !reg_rsp_valid [* READ_LATENCY - 1] ##1 reg_rsp_valid);

  a_reg_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_rsp_valid |-> $past(reg_take && reg_req_write)
      || $past(reg_take && !reg_req_write, READ_LATENCY));

  a_reg_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n) reg_read_wait |-> !reg_req_ready);

  a_reg_write_rate :
  assert property (@(posedge clk) disable iff (!rst_n) !reg_read_wait |-> reg_req_ready);

  // CMD_TAIL written in the cycle after it is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_valid <= 1'b0;
      tail_check <= 1'b0;
    end else begin
      tail_valid <= reg_take && reg_req_write && (reg_req_addr == REG_CMD_TAIL)
          && (reg_req_be[1:0] == 2'b11) && (int'(reg_req_func) < NF);
      tail_check <= tail_valid && !bit_of(quiesce, tail_func);
    end
  end

  always_ff @(posedge clk) begin
    tail_func       <= reg_req_func;
    tail_data       <= reg_req_wdata[IDX_W-1:0];
    tail_check_func <= tail_func;
    tail_expect     <= tail_data & cmd_mask[tail_func[CHK_FIDX_W-1:0]];
  end

  a_reg_tail_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_check |-> cmd_tail[tail_check_func[CHK_FIDX_W-1:0]] == tail_expect);

  // A read of CMD_TAIL sees the ring as it is one cycle after the read is taken
  always_ff @(posedge clk) begin
    tail_seen <= cmd_tail[reg_read_func[CHK_FIDX_W-1:0]];
  end

  a_reg_tail_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_rsp_valid && $past(reg_take && !reg_req_write, READ_LATENCY)
      && (reg_read_addr == REG_CMD_TAIL) && (int'(reg_read_func) < NF)
      |-> reg_rsp_rdata == DW_W'($past(tail_seen)));

  logic unused_reg;
  assign unused_reg = ^{reg_req_be, reg_req_wdata, tail_check_func};

  // ==========================================================================
  // Queues
  // ==========================================================================

  a_send_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) send_push |-> !send_full || send_pop);

  a_send_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) send_pop |-> !send_empty);

  a_out_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> !out_full || out_pop);

  a_out_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_pop |-> !out_empty);

  a_irq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) irq_queued <= 4'd8);

endmodule

bind ebl_inval ebl_inval_chk #(
    .NF   (NF),
    .IDX_W(IDX_W)
) u_inval_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .quiesce        (func.quiesce),
    .bme            (func.bme),
    .flr_ack        (flr_ack),
    .reg_req_valid  (regs.req_valid),
    .reg_req_ready  (regs.req_ready),
    .reg_req_write  (regs.req_write),
    .reg_req_func   (regs.req_func),
    .reg_req_addr   (regs.req_addr),
    .reg_req_wdata  (regs.req_wdata),
    .reg_req_be     (regs.req_be),
    .reg_rsp_valid  (regs.rsp_valid),
    .reg_rsp_rdata  (regs.rsp_rdata),
    .cmd_mask       (cmd_mask),
    .cmd_tail       (cmd_tail),
    .itag_req_valid (itag.req_valid),
    .itag_req_func  (itag.req_func),
    .itag_prefetch  (itag.req_prefetch),
    .itag_req_addr  (itag.req_addr),
    .itag_gnt       (itag.gnt),
    .itag_gnt_tag   (itag.gnt_tag),
    .itag_drop_valid(itag.drop_valid),
    .itag_drop_tag  (itag.drop_tag),
    .itag_func_full (itag.func_full),
    .itag_due       (itag.due),
    .icpl_valid     (icpl.valid),
    .icpl_tag       (icpl.tag),
    .ring_rdy       (tx_ring.rdy),
    .ring_gnt       (tx_ring.gnt),
    .ring_gnt_func  (tx_ring.gnt_func),
    .ring_req_valid (tx_ring.req_valid),
    .ring_req_ready (tx_ring.req_ready),
    .ring_req_func  (tx_ring.req_func),
    .ring_req_addr  (tx_ring.req_addr),
    .ring_req_tag   (tx_ring.req_tag),
    .ring_req_cookie(tx_ring.req_cookie),
    .wr_rdy         (tx_wr.rdy),
    .wr_gnt         (tx_wr.gnt),
    .wr_gnt_func    (tx_wr.gnt_func),
    .wr_req_valid   (tx_wr.req_valid),
    .wr_req_ready   (tx_wr.req_ready),
    .wr_req_func    (tx_wr.req_func),
    .wr_req_addr    (tx_wr.req_addr),
    .wr_req_len     (tx_wr.req_len),
    .wr_req_cookie  (tx_wr.req_cookie),
    .wr_data_valid  (tx_wr.data_valid),
    .wr_data_ready  (tx_wr.data_ready),
    .inv_valid      (inv.valid),
    .inv_func       (inv.func),
    .inv_epoch      (inv.epoch),
    .noncur_idle    (fence.noncur_idle),
    .irq_valid      (irq.valid),
    .irq_ready      (irq.ready),
    .irq_func       (irq.func),
    .irq_vector     (irq.vector),
    .fault_ready    (fault.ready),
    .read_valid     (u_exec.read_valid),
    .read_func      (u_exec.read_func),
    .select_valid   (u_exec.select_valid),
    .select_func    (u_exec.select_func),
    .decode_valid   (u_exec.decode_valid),
    .decode_func    (u_exec.decode_func),
    .wait_ready     (u_txwr.wait_ready),
    .wait_sent      (u_txwr.wait_sent),
    .wait_valid     (wait_valid),
    .wait_func      (wait_func),
    .wait_end       (wait_end),
    .take_valid     (take_valid),
    .take_func      (take_func),
    .flt_enable     (flt_enable),
    .flt_mask       (flt_mask),
    .flt_head       (flt_head),
    .flt_tail       (flt_tail),
    .flt_advance    (flt_advance),
    .flt_inflight   (u_fault.inflight),
    .send_push      (u_fetch.sum_valid),
    .send_full      (u_fetch.out_full),
    .send_pop       (u_fetch.tx.req_valid && u_fetch.tx.req_ready),
    .send_empty     (u_fetch.out_empty),
    .out_push       (u_txwr.sum_valid),
    .out_full       (u_txwr.out_full),
    .out_pop        (u_txwr.out_pop),
    .out_empty      (u_txwr.out_empty),
    .irq_queued     (u_txwr.irq_count),
    .wait_lost      (u_txwr.wait_lost),
    .wait_advance   (wait_advance),
    .flt_lost       (flt_lost),
    .flt_pop        (u_fault.pop)
);
