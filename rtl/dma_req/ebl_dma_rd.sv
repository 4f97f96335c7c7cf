// ============================================================================
// ebl_dma_rd.sv : read head check, reservation and error exit
// ============================================================================

module ebl_dma_rd
  import ebl_pkg::*;
  import ebl_dma_pkg::*;
#(
    parameter int NF       = 33,
    parameter int BLK_ID_W = 11,
    parameter int DESC_D_W = 84,
    parameter int XRES_W   = 45,
    parameter int MRD_W    = 71
) (
    input logic clk,
    input logic rst_n,

    input logic [        NF-1:0]                  bme,
    input logic [        NF-1:0]                  quiesce,
    input logic [        NF-1:0][     MRRS_W-1:0] mrrs,
    input logic [TICK_CNT_W-1:0]                  tick_count,
    input logic                                   tick_step,
    input logic [        NF-1:0][      TAG_W-1:0] tag_quota,
    input logic [        NF-1:0][BLK_COUNT_W-1:0] blk_quota,

    // picked read heads
    input  logic                  pick_valid,
    input  logic [    FUNC_W-1:0] pick_func,
    input  logic                  pick_err,
    input  logic                  pick_xdone,
    input  logic [TICK_CNT_W-1:0] pick_stamp,
    input  logic                  pick_epoch,
    input  logic                  pick_counted,
    input  logic [  DESC_D_W-1:0] pick_data,
    input  logic [    XRES_W-1:0] pick_xres,
    output logic                  engine_free,
    output logic                  rd_pop,
    output logic                  rd_return,
    output logic                  rd_yield,
    input  logic                  urgent_wait,
    output logic [    FUNC_W-1:0] rd_func,
    output logic [        NF-1:0] err_busy,

    // tag and block pools
    input  logic [            NF-1:0][      TAG_W-1:0] tags_used,
    input  logic [            NF-1:0][BLK_COUNT_W-1:0] blocks_used,
    input  logic [           TAG_W:0]                  dtag_avail,
    output logic                                       rsv_commit,
    output logic [  BURST_TAGS_W-1:0]                  rsv_tags,
    output logic [  BURST_BLKS_W-1:0]                  rsv_blocks,
    input  logic                                       blk_fits,
    output logic [  CHUNK_BLKS_W-1:0]                  blk_alloc_num,
    input  logic                                       blk_ready,
    output logic                                       blk_alloc_go,
    input  logic [CHUNK_MAX_BLKS-1:0][   BLK_ID_W-1:0] blk_alloc,
    output logic                                       tag_alloc,
    output logic [        FUNC_W-1:0]                  tag_alloc_func,
    output logic [  CHUNK_BLKS_W-1:0]                  tag_alloc_blocks,
    output logic [    TICK_CNT_W-1:0]                  tag_alloc_stamp,
    output logic                                       tag_alloc_epoch,
    input  logic [         TAG_W-1:0]                  tag_alloc_tag,

    // Internal contexts go first on the context port.
    input logic                               int_ctx_valid,
    input logic           [        TAG_W-1:0] int_ctx_tag,
    input ebl_itag_dest_e                     int_ctx_dest,
    input logic           [       FUNC_W-1:0] int_ctx_func,
    input logic           [LINE_OFFSET_W-1:0] int_ctx_addr,

    // slots answered without a request
    input  logic              reject_arm,
    input  logic [SLOT_W-1:0] reject_slot,
    output logic              reject_room,

    // Contexts and arms
    output logic                                              ctx_valid,
    output logic           [         TAG_W-1:0]               ctx_tag,
    output logic                                              ctx_internal,
    output ebl_itag_dest_e                                    ctx_dest,
    output logic           [        FUNC_W-1:0]               ctx_func,
    output logic           [        SLOT_W-1:0]               ctx_slot,
    output logic           [ CHUNK_INDEX_W-1:0]               ctx_chunk,
    output logic           [    PAGE_SHIFT-1:0]               ctx_offset,
    output logic           [ CHUNK_BYTES_W-1:0]               ctx_bytes,
    output logic           [ LINE_OFFSET_W-1:0]               ctx_addr,
    output logic           [CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] ctx_blocks,
    output logic                                              arm_valid,
    output logic           [        SLOT_W-1:0]               arm_slot,
    output logic           [  BURST_TAGS_W-1:0]               arm_chunks,
    output logic                                              arm_error,

    // reads to the issue lists
    output logic              issue_push,
    output logic [ TAG_W-1:0] issue_tag,
    output logic [FUNC_W-1:0] issue_func,
    output logic [ MRD_W-1:0] issue_info,

    // fault report, held until taken
    output logic                     fault_valid,
    input  logic                     fault_ack,
    output logic       [ FUNC_W-1:0] fault_func,
    output logic       [PASID_W-1:0] fault_pasid,
    output logic       [   VA_W-1:0] fault_va,
    output ebl_fault_e               fault_code,

    // fence counts
    output logic                    fence_add,
    output logic [BURST_TAGS_W-1:0] fence_add_count,
    output logic                    fence_dec,
    output logic [      FUNC_W-1:0] fence_func,
    output logic                    fence_epoch
);

  localparam int FIDX_W = (NF > 1) ? $clog2(NF) : 1;

  // Upper function bits are zero for a valid function.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FIDX_W-1:0] fi(input logic [FUNC_W-1:0] f);
    return ({1'b0, f} < (FUNC_W + 1)'(NF)) ? FIDX_W'(f) : '0;
  endfunction

  function automatic logic fbit(input logic [NF-1:0] vec, input logic [FUNC_W-1:0] f);
    return vec[fi(f)];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [SHIFT_W-1:0] chunk_shift(input logic [MRRS_W-1:0] size);
    return SHIFT_W'(LINE_OFFSET_W) + ((size > MRRS_W'(2)) ? SHIFT_W'(2) : SHIFT_W'(size));
  endfunction

  function automatic logic [PAGE_SHIFT-1:0] end_byte(input logic [LINE_INDEX_W-1:0] line,
                                                     input logic [AXI_LEN_W-1:0] beats);
    return PAGE_SHIFT'({line, {LINE_OFFSET_W{1'b1}}} + {beats, LINE_OFFSET_W'(0)});
  endfunction

  // ==========================================================================
  // Head shape
  // ==========================================================================

  typedef struct packed {
    logic [FUNC_W-1:0]       func;
    logic                    err;
    logic                    xdone;
    logic [TICK_CNT_W-1:0]   stamp;
    logic                    epoch;
    logic                    counted;
    logic [VA_W-1:0]         va;
    logic [PASID_W-1:0]      pasid;
    logic [SLOT_W-1:0]       slot;
    logic [PFN_W-1:0]        pfn;
    logic                    ns;
    ebl_fault_e              fault;
    logic [SHIFT_W-1:0]      shift;
    logic [PAGE_SHIFT-1:0]   last;
    logic [BURST_TAGS_W-1:0] chunks;
    logic [BURST_BLKS_W-1:0] blocks;
    logic [PAGE_SHIFT-1:0]   first_last;
    logic [CHUNK_BLKS_W-1:0] first_blocks;
    logic                    first_only;
  } head_t;

  head_t                  in_head;
  logic  [ AXI_LEN_W-1:0] in_len;
  logic  [PAGE_SHIFT-1:0] in_start;
  logic  [  PAGE_SHIFT:0] in_bound;

  // The chunk geometry is fixed here, from the MRRS seen at the pick.
  always_comb begin
    {in_head.va, in_head.pasid, in_len, in_head.slot} = pick_data;
    {in_head.pfn, in_head.ns, in_head.fault} = pick_xres;
    in_head.func = pick_func;
    in_head.err = pick_err;
    in_head.xdone = pick_xdone;
    in_head.stamp = pick_stamp;
    in_head.epoch = pick_epoch;
    in_head.counted = pick_counted;
    in_head.shift = chunk_shift(mrrs[fi(pick_func)]);

    in_start = in_head.va[PAGE_SHIFT-1:0];
    in_head.last = end_byte(in_head.va[PAGE_SHIFT-1:LINE_OFFSET_W], in_len);
    in_head.chunks = BURST_TAGS_W'((in_head.last >> in_head.shift) - (in_start >> in_head.shift)) + BURST_TAGS_W'(1);
    in_head.blocks = BURST_BLKS_W'((in_head.last >> BLK_SHIFT) - (in_start >> BLK_SHIFT)) + BURST_BLKS_W'(1);

    in_bound = (PAGE_SHIFT + 1)'(((PAGE_SHIFT + 1)'(in_start >> in_head.shift) + 1'b1) << in_head.shift);
    in_head.first_only = (in_bound > {1'b0, in_head.last});
    in_head.first_last = in_head.first_only ? in_head.last : PAGE_SHIFT'(in_bound - 1'b1);
    in_head.first_blocks = CHUNK_BLKS_W'((in_head.first_last >> BLK_SHIFT) - (in_start >> BLK_SHIFT)) + CHUNK_BLKS_W'(1);
  end

  // ==========================================================================
  // Head queue
  // ==========================================================================

  // Three entries cover a pick in flight and the head in the check, so the
  // pick needs only registered state to go ahead every cycle.
  localparam int IQ_DEPTH   = 3;
  localparam int IQ_COUNT_W = $clog2(IQ_DEPTH + 1);

  head_t [  IQ_DEPTH-1:0] iq;
  logic  [  IQ_DEPTH-1:0] iq_live;
  logic  [IQ_COUNT_W-1:0] iq_count;
  logic                   kill;
  logic                   kill_q;
  logic  [    FUNC_W-1:0] kill_func_q;
  logic                   in_push;
  logic                   iq_pop;
  head_t                  head;
  logic                   head_live;

  assign engine_free = (32'(iq_count) + 32'(pick_valid)) < IQ_DEPTH;
  assign head = iq[0];
  assign head_live = (iq_count != '0) && iq_live[0];

  // A head sent back takes every younger head of its function with it,
  // including the one picked in the same cycle, which arrives a cycle later.
  assign in_push = pick_valid && !(kill && pick_func == head.func)
                && !(kill_q && pick_func == kill_func_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      iq_count <= '0;
      iq_live  <= '0;
      kill_q   <= 1'b0;
    end else begin
      logic [IQ_DEPTH:0] live;
      logic [IQ_COUNT_W-1:0] kept;

      kill_q <= kill;
      live = {1'b0, iq_live};
      for (int i = 1; i < IQ_DEPTH; i++) begin
        if (kill && iq[i].func == head.func) begin
          live[i] = 1'b0;
        end
      end
      kept = iq_count - IQ_COUNT_W'(iq_pop);
      for (int i = 0; i < IQ_DEPTH; i++) begin
        iq_live[i] <= iq_pop ? live[i+1] : live[i];
        if (in_push && IQ_COUNT_W'(i) == kept) begin
          iq_live[i] <= 1'b1;
        end
      end
      iq_count <= kept + IQ_COUNT_W'(in_push);
    end
  end

  // The top entry reads as empty when the queue shifts.
  head_t [IQ_DEPTH:0] iq_pad;

  assign iq_pad = {head_t'(0), iq};

  always_ff @(posedge clk) begin
    logic [IQ_COUNT_W-1:0] kept;
    kept = iq_count - IQ_COUNT_W'(iq_pop);
    for (int i = 0; i < IQ_DEPTH; i++) begin
      if (in_push && IQ_COUNT_W'(i) == kept) begin
        iq[i] <= in_head;
      end else if (iq_pop) begin
        iq[i] <= iq_pad[i+1];
      end
    end
    kill_func_q <= head.func;
  end

  // ==========================================================================
  // Deadlines
  // ==========================================================================

  // Every entry's deadline is computed a cycle ahead from the stamp it will
  // hold, for the tick count as it is and as it will be after a tick, and the
  // tick step picks one. The tick count then reaches no reservation or queue
  // pop in the same cycle.
  logic [IQ_DEPTH-1:0] late_held;
  logic [IQ_DEPTH-1:0] late_stepped;
  logic [IQ_DEPTH-1:0] late;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_held    <= '0;
      late_stepped <= '0;
    end else begin
      logic [IQ_COUNT_W-1:0] kept;
      logic [TICK_CNT_W-1:0] stamp_next;
      kept = iq_count - IQ_COUNT_W'(iq_pop);
      for (int i = 0; i < IQ_DEPTH; i++) begin
        if (in_push && IQ_COUNT_W'(i) == kept) begin
          stamp_next = in_head.stamp;
        end else if (iq_pop) begin
          stamp_next = iq_pad[i+1].stamp;
        end else begin
          stamp_next = iq[i].stamp;
        end
        late_held[i] <= ((tick_count - stamp_next) >= TICK_CNT_W'(TIMEOUT_TICKS));
        late_stepped[i] <= ((tick_count + 1'b1 - stamp_next) >= TICK_CNT_W'(TIMEOUT_TICKS));
      end
    end
  end

  assign late = tick_step ? late_stepped : late_held;

  // ==========================================================================
  // Quota headroom
  // ==========================================================================

  // The headroom registers trail the tag manager's counts by one cycle, and
  // the counts trail a reservation by one more. The reservation of the
  // previous cycle is therefore added here, and anything older is already
  // in the counts. Releases only widen the headroom, so their lag is safe.
  logic [          NF-1:0][      TAG_W-1:0] tag_room;
  logic [          NF-1:0][BLK_COUNT_W-1:0] blk_room;
  logic                                     prev_commit;
  logic [      FUNC_W-1:0]                  prev_func;
  logic [BURST_TAGS_W-1:0]                  prev_chunks;
  logic [BURST_BLKS_W-1:0]                  prev_blocks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_room <= '0;
      blk_room <= '0;
    end else begin
      for (int f = 0; f < NF; f++) begin
        tag_room[f] <= (tags_used[f] < tag_quota[f]) ? tag_quota[f] - tags_used[f] : '0;
        blk_room[f] <= (blocks_used[f] < blk_quota[f]) ? blk_quota[f] - blocks_used[f] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_commit <= 1'b0;
    end else begin
      prev_commit <= rsv_commit;
    end
  end

  always_ff @(posedge clk) begin
    prev_func   <= head.func;
    prev_chunks <= head.chunks;
    prev_blocks <= head.blocks;
  end

  // ==========================================================================
  // Check and reservation
  // ==========================================================================

  logic                  bad;
  logic                  same;
  logic [BURST_TAGS_W:0] tag_need;
  logic [BURST_BLKS_W:0] blk_need;
  logic                  quota_ok;
  logic                  pool_ok;
  logic                  split_room;
  logic                  err_free;
  logic                  to_err;

  function automatic logic head_bad(input logic err, input logic xdone, input ebl_fault_e fault,
                                    input logic expired, input logic in_reset, input logic master);
    return err || !xdone || fault != FLT_NONE || expired || in_reset || !master;
  endfunction

  // Function state per entry
  logic [IQ_DEPTH-1:0] entry_reset;
  logic [IQ_DEPTH-1:0] entry_master;

  always_comb begin
    for (int i = 0; i < IQ_DEPTH; i++) begin
      entry_reset[i]  = fbit(quiesce, iq[i].func);
      entry_master[i] = fbit(bme, iq[i].func);
    end
  end

  // Bad heads behind a waiting head
  logic behind_bad;

  always_comb begin
    behind_bad = 1'b0;
    for (int i = 1; i < IQ_DEPTH; i++) begin
      if (32'(iq_count) > i && iq_live[i] && head_bad(
              iq[i].err, iq[i].xdone, iq[i].fault, late[i], entry_reset[i], entry_master[i]
          )) begin
        behind_bad = 1'b1;
      end
    end
  end

  assign bad = head_bad(head.err, head.xdone, head.fault, late[0], entry_reset[0], entry_master[0]);
  assign same = prev_commit && (prev_func == head.func);
  assign tag_need = (BURST_TAGS_W + 1)'(head.chunks) + (same ? (BURST_TAGS_W + 1)'(prev_chunks) : '0);
  assign blk_need = (BURST_BLKS_W + 1)'(head.blocks) + (same ? (BURST_BLKS_W + 1)'(prev_blocks) : '0);
  assign quota_ok = (TAG_W'(tag_need) <= tag_room[fi(head.func)]) &&
                    (BLK_COUNT_W'(blk_need) <= blk_room[fi(head.func)]);
  assign pool_ok = (dtag_avail >= (TAG_W + 1)'(head.chunks)) && blk_fits;

  // A bad head leaves through the error register. With that register busy,
  // it goes back to its queue rather than wait here in front of good heads.
  // A good head that waits for space goes back for a bad head behind it or
  // an urgent head still in its queue.
  assign to_err = head_live && bad && err_free;
  assign rsv_commit = head_live && !bad && quota_ok && pool_ok && split_room;
  assign rd_return = head_live && !bad && !quota_ok;
  assign rd_yield   = head_live && ((bad && !err_free)
                   || (!bad && quota_ok && !pool_ok && (urgent_wait || behind_bad)));
  assign rd_pop = rsv_commit || to_err;
  assign rd_func = head.func;
  assign kill = rd_return || rd_yield;
  assign iq_pop = (iq_count != '0) && (!iq_live[0] || rd_pop || kill);

  assign rsv_tags = head.chunks;
  assign rsv_blocks = head.blocks;

  // The descriptor's fence count moves to its tags, one per chunk.
  assign fence_add = rsv_commit && head.counted;
  assign fence_add_count = head.chunks - 1'b1;
  assign fence_dec = to_err && head.counted;
  assign fence_func = head.func;
  assign fence_epoch = head.epoch;

  // ==========================================================================
  // Splitter
  // ==========================================================================

  logic                    good_arm;
  logic [      SLOT_W-1:0] good_arm_slot;
  logic [BURST_TAGS_W-1:0] good_arm_chunks;
  logic                    arm_hold;

  ebl_dma_rd_split #(
      .BLK_ID_W(BLK_ID_W),
      .MRD_W   (MRD_W)
  ) u_split (
      .clk             (clk),
      .rst_n           (rst_n),
      .push            (rsv_commit),
      .push_func       (head.func),
      .push_slot       (head.slot),
      .push_stamp      (head.stamp),
      .push_epoch      (head.epoch),
      .push_pfn        (head.pfn),
      .push_ns         (head.ns),
      .push_shift      (head.shift),
      .push_start      (head.va[PAGE_SHIFT-1:0]),
      .push_last       (head.last),
      .push_first_last (head.first_last),
      .push_first_blks (head.first_blocks),
      .push_first_only (head.first_only),
      .room            (split_room),
      .arm_hold        (arm_hold),
      .blk_alloc_num   (blk_alloc_num),
      .blk_ready       (blk_ready),
      .blk_alloc_go    (blk_alloc_go),
      .blk_alloc       (blk_alloc),
      .tag_alloc       (tag_alloc),
      .tag_alloc_func  (tag_alloc_func),
      .tag_alloc_blocks(tag_alloc_blocks),
      .tag_alloc_stamp (tag_alloc_stamp),
      .tag_alloc_epoch (tag_alloc_epoch),
      .tag_alloc_tag   (tag_alloc_tag),
      .int_ctx_valid   (int_ctx_valid),
      .int_ctx_tag     (int_ctx_tag),
      .int_ctx_dest    (int_ctx_dest),
      .int_ctx_func    (int_ctx_func),
      .int_ctx_addr    (int_ctx_addr),
      .ctx_valid       (ctx_valid),
      .ctx_tag         (ctx_tag),
      .ctx_internal    (ctx_internal),
      .ctx_dest        (ctx_dest),
      .ctx_func        (ctx_func),
      .ctx_slot        (ctx_slot),
      .ctx_chunk       (ctx_chunk),
      .ctx_offset      (ctx_offset),
      .ctx_bytes       (ctx_bytes),
      .ctx_addr        (ctx_addr),
      .ctx_blocks      (ctx_blocks),
      .issue_push      (issue_push),
      .issue_tag       (issue_tag),
      .issue_func      (issue_func),
      .issue_info      (issue_info),
      .arm_valid       (good_arm),
      .arm_slot        (good_arm_slot),
      .arm_chunks      (good_arm_chunks)
  );

  // ==========================================================================
  // Error exit
  // ==========================================================================

  logic                     err_valid;
  logic                     err_report;
  logic       [ FUNC_W-1:0] err_func;
  logic       [ SLOT_W-1:0] err_slot;
  logic       [PASID_W-1:0] err_pasid;
  logic       [   VA_W-1:0] err_va;
  ebl_fault_e               err_fault;
  logic                     err_arm_req;
  logic                     err_arm_go;

  // A faulted head reports its fault before its slot is answered.
  assign err_free    = !err_valid;
  assign err_arm_req = err_valid && !err_report;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid  <= 1'b0;
      err_report <= 1'b0;
    end else begin
      if (to_err) begin
        err_valid  <= 1'b1;
        err_report <= head.xdone && head.fault != FLT_NONE;
      end else begin
        if (err_report && fault_ack) begin
          err_report <= 1'b0;
        end
        if (err_arm_go) begin
          err_valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (to_err) begin
      err_func  <= head.func;
      err_slot  <= head.slot;
      err_pasid <= head.pasid;
      err_va    <= head.va;
      err_fault <= head.fault;
    end
  end

  always_comb begin
    err_busy = '0;
    if (err_valid) begin
      err_busy[fi(err_func)] = 1'b1;
    end
  end

  assign fault_valid = err_valid && err_report;
  assign fault_func  = err_func;
  assign fault_pasid = err_pasid;
  assign fault_va    = err_va;
  assign fault_code  = err_fault;

  // ==========================================================================
  // Arm port
  // ==========================================================================

  localparam int REJECT_DEPTH   = 4;
  localparam int REJECT_COUNT_W = $clog2(REJECT_DEPTH + 1);

  logic                      reject_empty;
  logic [        SLOT_W-1:0] reject_head;
  logic [REJECT_COUNT_W-1:0] reject_count;
  logic                      reject_pop;

  // Unused library outputs
  /* verilator lint_off PINCONNECTEMPTY */
  ebl_sync_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(REJECT_DEPTH)
  ) u_reject_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (reject_arm),
      .push_data(reject_slot),
      .full     (),
      .pop      (reject_pop),
      .pop_data (reject_head),
      .empty    (reject_empty),
      .count    (reject_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign reject_room = (reject_count < REJECT_COUNT_W'(REJECT_DEPTH - 1));

  // A burst arms as its last context leaves, and that cannot wait. Error
  // and reject arms take the free cycles, and one that loses makes the
  // splitter hold back the next last chunk, so it waits two cycles at most.
  assign err_arm_go  = err_arm_req && !good_arm;
  assign reject_pop  = !good_arm && !err_arm_req && !reject_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_valid <= 1'b0;
      arm_hold  <= 1'b0;
    end else begin
      arm_valid <= good_arm || err_arm_req || !reject_empty;
      arm_hold  <= good_arm && (err_arm_req || !reject_empty);
    end
  end

  always_ff @(posedge clk) begin
    if (good_arm) begin
      arm_slot   <= good_arm_slot;
      arm_chunks <= good_arm_chunks;
      arm_error  <= 1'b0;
    end else if (err_arm_req) begin
      arm_slot   <= err_slot;
      arm_chunks <= '0;
      arm_error  <= 1'b1;
    end else begin
      arm_slot   <= reject_head;
      arm_chunks <= '0;
      arm_error  <= 1'b1;
    end
  end

endmodule
