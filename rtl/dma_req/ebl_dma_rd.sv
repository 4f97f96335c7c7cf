// ============================================================================
// ebl_dma_rd.sv : read splitting, reservation and tag contexts
// ============================================================================

module ebl_dma_rd
  import ebl_pkg::*;
#(
    parameter int NF       = 33,
    parameter int BLK_ID_W = 11,
    parameter int DESC_D_W = 84,
    parameter int XRES_W   = 45,
    parameter int MRD_W    = 71
) (
    input logic clk,
    input logic rst_n,

    input logic [        NF-1:0]            bme,
    input logic [        NF-1:0]            quiesce,
    input logic [        NF-1:0][      2:0] mrrs,
    input logic [TICK_CNT_W-1:0]            tick_count,
    input logic [        NF-1:0][TAG_W-1:0] tag_quota,
    input logic [        NF-1:0][     12:0] blk_quota,

    // picked read head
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

    // tag and block pools
    input  logic [        NF-1:0][   TAG_W-1:0] tags_used,
    input  logic [        NF-1:0][        12:0] blocks_used,
    input  logic [       TAG_W:0]               dtag_avail,
    output logic                                rsv_commit,
    output logic [           5:0]               rsv_tags,
    output logic [           6:0]               rsv_blocks,
    input  logic                                blk_fits,
    output logic [           2:0]               blk_alloc_num,
    input  logic [           3:0][BLK_ID_W-1:0] blk_alloc,
    output logic                                tag_alloc,
    output logic [           3:0]               tag_alloc_blocks,
    output logic [TICK_CNT_W-1:0]               tag_alloc_stamp,
    output logic                                tag_alloc_epoch,
    input  logic [     TAG_W-1:0]               tag_alloc_tag,

    // internal tag contexts go first on the context port
    input logic                        int_ctx_valid,
    input logic           [ TAG_W-1:0] int_ctx_tag,
    input ebl_itag_dest_e              int_ctx_dest,
    input logic           [FUNC_W-1:0] int_ctx_func,
    input logic           [       6:0] int_ctx_addr,

    // slots answered without a request
    input  logic              reject_arm,
    input  logic [SLOT_W-1:0] reject_slot,
    output logic              reject_room,

    // contexts and arms to the buffer
    output logic                                              ctx_valid,
    output logic           [         TAG_W-1:0]               ctx_tag,
    output logic                                              ctx_internal,
    output ebl_itag_dest_e                                    ctx_dest,
    output logic           [        FUNC_W-1:0]               ctx_func,
    output logic           [        SLOT_W-1:0]               ctx_slot,
    output logic           [               4:0]               ctx_chunk,
    output logic           [              11:0]               ctx_offset,
    output logic           [               9:0]               ctx_bytes,
    output logic           [               6:0]               ctx_addr,
    output logic           [CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] ctx_blocks,
    output logic                                              arm_valid,
    output logic           [        SLOT_W-1:0]               arm_slot,
    output logic           [               5:0]               arm_chunks,
    output logic                                              arm_error,

    // reads to the issue lists
    output logic              issue_push,
    output logic [ TAG_W-1:0] issue_tag,
    output logic [FUNC_W-1:0] issue_func,
    output logic [ MRD_W-1:0] issue_info,

    // fault report, held until taken
    output logic                     fault_valid,
    input  logic                     fault_ack,
    output logic       [PASID_W-1:0] fault_pasid,
    output logic       [   VA_W-1:0] fault_va,
    output ebl_fault_e               fault_code,

    // fence counts
    output logic              fence_add,
    output logic [       5:0] fence_add_count,
    output logic              fence_dec,
    output logic [FUNC_W-1:0] fence_func,
    output logic              fence_epoch
);

  localparam int FIDX_W = (NF > 1) ? $clog2(NF) : 1;

  // upper function bits are zero for a valid function
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FIDX_W-1:0] fi(input logic [FUNC_W-1:0] f);
    return ({1'b0, f} < (FUNC_W + 1)'(NF)) ? FIDX_W'(f) : '0;
  endfunction

  function automatic logic fbit(input logic [NF-1:0] vec, input logic [FUNC_W-1:0] f);
    return vec[fi(f)];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Burst register
  // ==========================================================================

  typedef enum logic [1:0] {
    RS_IDLE,
    RS_EVAL,
    RS_CHUNK,
    RS_ARM
  } rd_state_e;

  rd_state_e                   state;
  logic       [    FUNC_W-1:0] func;
  logic                        err;
  logic                        xdone;
  logic       [TICK_CNT_W-1:0] stamp;
  logic                        epoch;
  logic                        counted;
  logic       [      VA_W-1:0] va;
  logic       [   PASID_W-1:0] pasid;
  logic       [ AXI_LEN_W-1:0] len;
  logic       [    SLOT_W-1:0] slot;
  logic       [     PFN_W-1:0] pfn;
  logic                        ns;
  ebl_fault_e                  fault;

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      func                   <= pick_func;
      err                    <= pick_err;
      xdone                  <= pick_xdone;
      stamp                  <= pick_stamp;
      epoch                  <= pick_epoch;
      counted                <= pick_counted;
      {va, pasid, len, slot} <= pick_data;
      {pfn, ns, fault}       <= pick_xres;
    end
  end

  // ==========================================================================
  // Burst shape and limits
  // ==========================================================================

  // The chunk and block counts, the age and the quota headroom are all
  // registered a cycle before the reservation, to keep the per-function
  // counters off the commit path. Only this engine adds to the counters and
  // it never evaluates within four cycles of a commit, so the headroom it
  // reads already holds the last commit, and releases only make it larger.
  function automatic logic [3:0] chunk_shift(input logic [2:0] size);
    return 4'd7 + ((size > 3'd2) ? 4'd2 : 4'(size));
  endfunction

  function automatic logic [11:0] end_byte(input logic [4:0] line,
                                           input logic [AXI_LEN_W-1:0] beats);
    return 12'({line, 7'h7F} + {beats, 7'h00});
  endfunction

  logic [         11:0]            start;
  logic [         11:0]            last_byte;
  logic [          3:0]            shift;
  logic [          5:0]            chunks;
  logic [          6:0]            blocks;
  logic                            late;
  logic                            bad;
  logic                            quota_ok;
  logic                            pool_ok;
  logic [         11:0]            pick_va;
  logic [AXI_LEN_W-1:0]            pick_len;
  logic [         11:0]            pick_last;
  logic [          3:0]            pick_shift;
  logic [       NF-1:0][TAG_W-1:0] tag_room;
  logic [       NF-1:0][     12:0] blk_room;

  assign start      = va[11:0];
  assign last_byte  = end_byte(va[11:7], len);
  assign shift      = chunk_shift(mrrs[fi(func)]);
  assign pick_va    = pick_data[DESC_D_W-VA_W+:12];
  assign pick_len   = pick_data[SLOT_W+:AXI_LEN_W];
  assign pick_last  = end_byte(pick_va[11:7], pick_len);
  assign pick_shift = chunk_shift(mrrs[fi(pick_func)]);

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      chunks <= 6'((pick_last >> pick_shift) - (pick_va >> pick_shift)) + 6'd1;
      blocks <= 7'((pick_last >> BLK_SHIFT) - (pick_va >> BLK_SHIFT)) + 7'd1;
      late   <= ((tick_count - pick_stamp) >= TICK_CNT_W'(TIMEOUT_TICKS));
    end else begin
      late <= ((tick_count - stamp) >= TICK_CNT_W'(TIMEOUT_TICKS));
    end
  end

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

  assign rsv_tags = chunks;
  assign rsv_blocks = blocks;

  assign bad = err || !xdone || fault != FLT_NONE || fbit(
      quiesce, func
  ) || !fbit(
      bme, func
  ) || late;
  assign quota_ok = (TAG_W'(chunks) <= tag_room[fi(func)]) && (13'(blocks) <= blk_room[fi(func)]);
  assign pool_ok = (dtag_avail >= (TAG_W + 1)'(chunks)) && blk_fits;

  // ==========================================================================
  // Chunk walk
  // ==========================================================================

  logic [              11:0]               chunk_start;
  logic [              11:0]               chunk_last;
  logic [              11:0]               boundary;
  logic [               5:0]               chunk_index;
  logic [               3:0]               chunk_blocks;
  logic [               3:0]               blocks_done;
  logic [               3:0]               blocks_left;
  logic [               2:0]               take;
  logic                                    chunk_complete;
  logic                                    ctx_pending;
  logic                                    ctx_send;
  logic                                    ctx_load;
  logic                                    last_chunk;
  logic [CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] block_list;

  assign boundary     = ((chunk_start >> shift) + 1'b1) << shift;
  assign last_chunk   = (boundary > last_byte) || (boundary == '0);
  assign chunk_last   = last_chunk ? last_byte : boundary - 1'b1;
  assign chunk_blocks = 4'((chunk_last >> BLK_SHIFT) - (chunk_start >> BLK_SHIFT)) + 4'd1;
  assign blocks_left  = chunk_blocks - blocks_done;

  // the context register frees up when it is sent or was empty
  assign ctx_send     = ctx_pending && !int_ctx_valid;

  always_comb begin
    take = '0;
    if (state == RS_CHUNK && (!ctx_pending || ctx_send)) begin
      take = (blocks_left > 4'd4) ? 3'd4 : 3'(blocks_left);
    end
  end

  assign chunk_complete = (state == RS_CHUNK) && (!ctx_pending || ctx_send)
                       && (4'(take) == blocks_left);
  assign ctx_load = chunk_complete;
  assign blk_alloc_num = take;
  assign tag_alloc = ctx_load;
  assign tag_alloc_blocks = chunk_blocks;
  assign tag_alloc_stamp = stamp;
  assign tag_alloc_epoch = epoch;

  // ==========================================================================
  // Sequence
  // ==========================================================================

  logic arm_pending;
  logic error_arm;
  logic fault_done;

  // The next head can be picked in the cycle the burst arms, because the
  // burst register is loaded only in the cycle after the pick.
  assign engine_free = (state == RS_IDLE) || (state == RS_ARM && !ctx_pending);

  always_comb begin
    rd_pop     = 1'b0;
    rd_return  = 1'b0;
    rd_yield   = 1'b0;
    rsv_commit = 1'b0;
    if (state == RS_EVAL) begin
      if (bad) begin
        rd_pop = !arm_pending && (fault == FLT_NONE || !xdone || fault_done);
      end else if (!quota_ok) begin
        rd_return = 1'b1;
      end else if (pool_ok) begin
        rd_pop     = 1'b1;
        rsv_commit = 1'b1;
      end else if (urgent_wait) begin
        rd_yield = 1'b1;
      end
    end
  end

  assign rd_func = func;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= RS_IDLE;
      fault_valid <= 1'b0;
      fault_done  <= 1'b0;
      error_arm   <= 1'b0;
    end else begin
      error_arm <= 1'b0;
      unique case (state)
        RS_IDLE: begin
          fault_done <= 1'b0;
          if (pick_valid) begin
            state <= RS_EVAL;
          end
        end
        RS_EVAL: begin
          if (bad) begin
            if (xdone && fault != FLT_NONE && !fault_done && !fault_valid) begin
              fault_valid <= 1'b1;
            end
            if (rd_pop) begin
              error_arm <= 1'b1;
              state     <= RS_IDLE;
            end
          end else if (rd_return || rd_yield) begin
            state <= RS_IDLE;
          end else if (rsv_commit) begin
            state       <= RS_CHUNK;
            chunk_start <= start;
            chunk_index <= '0;
            blocks_done <= '0;
          end
        end
        RS_CHUNK: begin
          if (chunk_complete) begin
            blocks_done <= '0;
            chunk_start <= chunk_last + 1'b1;
            chunk_index <= chunk_index + 1'b1;
            if (last_chunk) begin
              state <= RS_ARM;
            end
          end else begin
            blocks_done <= blocks_done + 4'(take);
          end
        end
        RS_ARM: begin
          if (!ctx_pending) begin
            state <= RS_IDLE;
          end
        end
        default: state <= RS_IDLE;
      endcase
      if (fault_valid && fault_ack) begin
        fault_valid <= 1'b0;
        fault_done  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < 4; l++) begin
      if (l < int'(take)) begin
        block_list[3'(blocks_done)+3'(l)] <= blk_alloc[l];
      end
    end
  end

  assign fault_pasid     = pasid;
  assign fault_va        = va;
  assign fault_code      = fault;

  // ==========================================================================
  // Fence counts
  // ==========================================================================

  // The descriptor's count moves to its tags, one per chunk.
  assign fence_add       = rsv_commit && counted;
  assign fence_add_count = chunks - 1'b1;
  assign fence_dec       = rd_pop && bad && counted;
  assign fence_func      = func;
  assign fence_epoch     = epoch;

  // ==========================================================================
  // Context register
  // ==========================================================================

  logic [         TAG_W-1:0]               dma_tag;
  logic [        FUNC_W-1:0]               dma_func;
  logic [        SLOT_W-1:0]               dma_slot;
  logic [               4:0]               dma_chunk;
  logic [              11:0]               dma_offset;
  logic [               9:0]               dma_bytes;
  logic [               6:0]               dma_addr;
  logic [CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] dma_blocks;
  logic [         MRD_W-1:0]               dma_info;
  logic [CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] load_blocks;
  logic [         MRD_W-1:0]               load_info;

  // blocks of the last allocation cycle join those already taken
  always_comb begin
    load_blocks = block_list;
    for (int l = 0; l < 4; l++) begin
      if (l < int'(take)) begin
        load_blocks[3'(blocks_done)+3'(l)] = blk_alloc[l];
      end
    end
  end

  // memory read: address, DW count and byte enables
  always_comb begin
    logic [9:0] dwords;
    logic [3:0] first_be;
    logic [3:0] last_be;
    dwords   = 10'((chunk_last >> 2) - (chunk_start >> 2)) + 10'd1;
    first_be = 4'b1111 << chunk_start[1:0];
    last_be  = 4'b1111 >> (2'd3 - chunk_last[1:0]);
    if (dwords == 10'd1) begin
      first_be = first_be & last_be;
      last_be  = 4'b0000;
    end
    load_info = {pfn, chunk_start, dwords, first_be, last_be, ns};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_pending <= 1'b0;
    end else begin
      ctx_pending <= ctx_load || (ctx_pending && !ctx_send);
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_load) begin
      dma_tag    <= tag_alloc_tag;
      dma_func   <= func;
      dma_slot   <= slot;
      dma_chunk  <= chunk_index[4:0];
      dma_offset <= chunk_start - start;
      dma_bytes  <= 10'(chunk_last - chunk_start + 1'b1);
      dma_addr   <= chunk_start[6:0];
      dma_blocks <= load_blocks;
      dma_info   <= load_info;
    end
  end

  assign ctx_valid    = int_ctx_valid || ctx_pending;
  assign ctx_tag      = int_ctx_valid ? int_ctx_tag : dma_tag;
  assign ctx_internal = int_ctx_valid;
  assign ctx_dest     = int_ctx_valid ? int_ctx_dest : ITAG_WALK;
  assign ctx_func     = int_ctx_valid ? int_ctx_func : dma_func;
  assign ctx_slot     = int_ctx_valid ? '0 : dma_slot;
  assign ctx_chunk    = int_ctx_valid ? '0 : dma_chunk;
  assign ctx_offset   = int_ctx_valid ? '0 : dma_offset;
  assign ctx_bytes    = int_ctx_valid ? 10'(BLK_BYTES) : dma_bytes;
  assign ctx_addr     = int_ctx_valid ? int_ctx_addr : dma_addr;
  assign ctx_blocks   = int_ctx_valid ? '0 : dma_blocks;

  assign issue_push   = ctx_send;
  assign issue_tag    = dma_tag;
  assign issue_func   = dma_func;
  assign issue_info   = dma_info;

  // ==========================================================================
  // Arm port
  // ==========================================================================

  logic              reject_empty;
  logic [SLOT_W-1:0] reject_head;
  logic [       2:0] reject_count;
  logic              reject_pop;
  logic              arm_own;

  // unused outputs of the library block are left open
  /* verilator lint_off PINCONNECTEMPTY */
  ebl_sync_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(4)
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

  assign reject_room = (reject_count < 3'd3);

  // A burst arms once its last context has left, an error as it retires.
  assign arm_pending = (state == RS_ARM) && !ctx_pending;
  assign arm_own     = arm_pending || error_arm;
  assign reject_pop  = !arm_own && !reject_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_valid <= 1'b0;
    end else begin
      arm_valid <= arm_own || !reject_empty;
    end
  end

  always_ff @(posedge clk) begin
    if (arm_own) begin
      arm_slot   <= slot;
      arm_chunks <= error_arm ? '0 : chunk_index;
      arm_error  <= error_arm;
    end else begin
      arm_slot   <= reject_head;
      arm_chunks <= '0;
      arm_error  <= 1'b1;
    end
  end

endmodule
