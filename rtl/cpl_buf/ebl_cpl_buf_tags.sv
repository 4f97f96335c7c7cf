// ============================================================================
// ebl_cpl_buf_tags.sv : dynamic tag state and completion decisions
// ============================================================================

module ebl_cpl_buf_tags
  import ebl_pkg::*;
#(
    parameter int NUM_TAGS  = 512,
    parameter int BLK_ID_W  = 11,
    parameter int CTX_DEPTH = NUM_TAGS + INT_TAGS,
    parameter int CTX_IDX_W = $clog2(CTX_DEPTH),
    parameter int DMA_IDX_W = $clog2(NUM_TAGS),
    parameter int ITAG_W    = $clog2(CTX_DEPTH - NUM_TAGS)
) (
    input logic clk,
    input logic rst_n,

    // Dynamic state reads
    input logic [     SEGS-1:0][CTX_IDX_W-1:0] read_tag,
    input logic [CTX_IDX_W-1:0]                read_retire_tag,

    // checked lanes
    input logic [SEGS-1:0]                                   c_valid,
    input logic [SEGS-1:0]                                   c_first,
    input logic [SEGS-1:0]                                   c_last,
    input logic [SEGS-1:0]                                   c_malformed,
    input logic [SEGS-1:0][  LANE_PIECE_W-1:0]               c_piece,
    input logic [SEGS-1:0][     CTX_IDX_W-1:0]               c_tag,
    input logic [SEGS-1:0]                                   c_in_range,
    input logic [SEGS-1:0][  CPL_STATUS_W-1:0]               c_status,
    input logic [SEGS-1:0]                                   c_poisoned,
    input logic [SEGS-1:0]                                   c_rid_ok,
    input logic [SEGS-1:0][        FUNC_W-1:0]               c_rid_func,
    input logic [SEGS-1:0]                                   c_place_ok,
    input logic [SEGS-1:0][CHUNK_MAX_BLKS-1:0]               c_claim,
    input logic [SEGS-1:0][CHUNK_MAX_BLKS-1:0]               c_expect,
    input logic [SEGS-1:0][   CHUNK_BLK_W-1:0]               c_first_blk,
    input logic [SEGS-1:0][  CPL_PIECES_W-1:0]               c_pieces,
    input logic [SEGS-1:0]                                   c_extra,
    input logic [SEGS-1:0]                                   c_internal,
    input logic [SEGS-1:0]                                   c_dest,
    input logic [SEGS-1:0][        SLOT_W-1:0]               c_slot,
    input logic [SEGS-1:0][        FUNC_W-1:0]               c_func,
    input logic [SEGS-1:0][CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] c_blocks,
    input logic [SEGS-1:0][         HDR_W-1:0]               c_raw_hdr,

    // checked retirement
    input logic                        rc_valid,
    input logic        [CTX_IDX_W-1:0] rc_tag,
    input logic                        rc_in_range,
    input ebl_retire_e                 rc_reason,
    input logic                        rc_internal,
    input logic                        rc_dest,
    input logic        [   SLOT_W-1:0] rc_slot,
    input logic        [   FUNC_W-1:0] rc_func,

    // allocation and release of tags
    input logic                                ctx_valid,
    input logic [CTX_IDX_W-1:0]                ctx_tag,
    input logic [     SEGS-1:0]                release_now,
    input logic [     SEGS-1:0][CTX_IDX_W-1:0] release_now_tag,

    // Drain look-up of finished tags
    input  logic [DMA_IDX_W-1:0] drain_tag,
    output logic                 drain_okay,
    output logic                 drain_quarantine,

    // block writes
    output logic [SEGS-1:0][1:0]               d_write,
    output logic [SEGS-1:0][1:0][BLK_ID_W-1:0] d_write_block,

    // error events
    output logic          [SEGS-1:0]             d_err_valid,
    output logic          [SEGS-1:0][FUNC_W-1:0] d_err_func,
    output ebl_err_code_e [SEGS-1:0]             d_err_code,
    output logic          [SEGS-1:0][ HDR_W-1:0] d_err_hdr,

    // Finished tags. Source 0 is the retire lane and source 1 + s is lane s.
    output logic             [SEGS:0]             d_done,
    output logic             [SEGS:0]             d_done_internal,
    output logic             [SEGS:0][SLOT_W-1:0] d_done_slot,
    output logic             [SEGS:0][ITAG_W-1:0] d_done_itag,
    output ebl_icpl_status_e [SEGS:0]             d_done_status,
    output logic             [SEGS:0]             d_done_silent,
    output logic             [SEGS:0]             d_done_quarantine,
    output logic             [SEGS:0]             d_done_dest,
    output logic             [SEGS:0][FUNC_W-1:0] d_done_func,

    // completion timeouts that took effect
    output logic              d_timeout,
    output logic [FUNC_W-1:0] d_timeout_func,
    output logic [ TAG_W-1:0] d_timeout_tag
);

  localparam int SOURCES     = SEGS + 1;
  localparam int SRC_RETIRE  = 0;
  localparam int GROUP_SHIFT = 4;
  localparam int BLK_INDEX_W = $clog2(CHUNK_MAX_BLKS);
  localparam int BLK_SUM_W   = 5;
  localparam int GROUPS      = (CTX_DEPTH + (1 << GROUP_SHIFT) - 1) >> GROUP_SHIFT;

  typedef enum logic [1:0] {
    TAG_FREE     = 2'd0,
    TAG_ACTIVE   = 2'd1,
    TAG_COMPLETE = 2'd2,
    TAG_RETIRED  = 2'd3
  } tag_state_e;

  typedef struct packed {
    tag_state_e                state;
    logic [CHUNK_MAX_BLKS-1:0] received;
    logic                      err;
    logic                      term;
    logic                      drop;
  } tag_dyn_t;

  localparam tag_dyn_t DYN_FRESH = '{
      state: TAG_ACTIVE,
      received: '0,
      err: 1'b0,
      term: 1'b0,
      drop: 1'b0
  };

  // ==========================================================================
  // Dynamic state and its read stage
  // ==========================================================================

  tag_dyn_t [CTX_DEPTH-1:0] dyn_q;
  tag_dyn_t [     SEGS-1:0] c_dyn;
  tag_dyn_t                 rc_dyn;

  tag_dyn_t [     SEGS-1:0] b_dyn;
  tag_dyn_t                 rb_dyn;

  // A tag past the end of the table reads as free.
  always_comb begin
    for (int l = 0; l < SEGS; l++) begin
      b_dyn[l] = (32'(read_tag[l]) < CTX_DEPTH) ? dyn_q[read_tag[l]] : '0;
    end
    rb_dyn = (32'(read_retire_tag) < CTX_DEPTH) ? dyn_q[read_retire_tag] : '0;
  end

  always_ff @(posedge clk) begin
    c_dyn  <= b_dyn;
    rc_dyn <= rb_dyn;
  end

  tag_state_e drain_state;
  logic       drain_err;
  logic       drain_term;

  assign drain_state      = dyn_q[CTX_IDX_W'(drain_tag)].state;
  assign drain_err        = dyn_q[CTX_IDX_W'(drain_tag)].err;
  assign drain_term       = dyn_q[CTX_IDX_W'(drain_tag)].term;
  assign drain_okay       = (drain_state == TAG_COMPLETE) && !drain_err;
  assign drain_quarantine = (drain_state == TAG_RETIRED) && !drain_term;

  // ==========================================================================
  // Forwarding of the last two cycles' writes
  // ==========================================================================

  // A completion or retire write is registered and applied to the state a
  // cycle after it is decided, to keep the decision off the fan-out into
  // every entry. The read stage therefore misses the writes of the last two
  // cycles, and both are forwarded.
  logic     [SOURCES-1:0]                last_we;
  logic     [SOURCES-1:0][CTX_IDX_W-1:0] last_tag;
  tag_dyn_t [SOURCES-1:0]                last_val;
  logic     [SOURCES-1:0]                prev_we;
  tag_dyn_t [SOURCES-1:0]                prev_val;
  logic     [   SEGS-1:0]                last_release;
  logic                                  last_ctx;

  // A release is applied a cycle after it arrives, to keep the drain and the
  // internal answer off the state update. The tag goes back to its owner
  // registered too, so it cannot be allocated before the release is applied,
  // and an allocation in the same cycle wins.
  logic     [   SEGS-1:0]                release_q;
  logic     [   SEGS-1:0][CTX_IDX_W-1:0] release_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_q <= '0;
    end else begin
      release_q <= release_now;
    end
  end

  always_ff @(posedge clk) begin
    release_tag_q <= release_now_tag;
  end

  // The tag compares of every forward are registered from the read stage,
  // so only the write enables of the last cycles are left on the path.
  function automatic tag_dyn_t forward(
      input tag_dyn_t stored, input logic [SOURCES-1:0] old_we, input logic [SOURCES-1:0] old_hit,
      input tag_dyn_t [SOURCES-1:0] old_val, input logic [SOURCES-1:0] we,
      input logic [SOURCES-1:0] we_hit, input tag_dyn_t [SOURCES-1:0] we_val,
      input logic [SEGS-1:0] rel, input logic [SEGS-1:0] rel_hit, input logic alloc,
      input logic alloc_hit);
    tag_dyn_t value;
    value = stored;
    for (int s = 0; s < SOURCES; s++) begin
      if (old_we[s] && old_hit[s]) begin
        value = old_val[s];
      end
    end
    for (int s = 0; s < SOURCES; s++) begin
      if (we[s] && we_hit[s]) begin
        value = we_val[s];
      end
    end
    for (int l = 0; l < SEGS; l++) begin
      if (rel[l] && rel_hit[l]) begin
        value.state = TAG_FREE;
      end
    end
    if (alloc && alloc_hit) begin
      value = DYN_FRESH;
    end
    return value;
  endfunction

  logic     [SOURCES-1:0]                src_we;
  logic     [SOURCES-1:0][CTX_IDX_W-1:0] src_tag;
  tag_dyn_t [SOURCES-1:0]                src_val;

  // tag matches, one stage early
  logic     [   SEGS-1:0][  SOURCES-1:0] lane_old_hit;
  logic     [   SEGS-1:0][  SOURCES-1:0] lane_we_hit;
  logic     [   SEGS-1:0][     SEGS-1:0] lane_rel_hit;
  logic     [   SEGS-1:0]                lane_ctx_hit;
  logic     [   SEGS-1:0]                lane_ret_hit;
  logic     [   SEGS-1:0][     SEGS-1:0] lane_pair_hit;
  logic     [SOURCES-1:0]                ret_old_hit;
  logic     [SOURCES-1:0]                ret_we_hit;
  logic     [   SEGS-1:0]                ret_rel_hit;
  logic                                  ret_ctx_hit;

  always_ff @(posedge clk) begin
    for (int l = 0; l < SEGS; l++) begin
      for (int s = 0; s < SOURCES; s++) begin
        lane_old_hit[l][s] <= (last_tag[s] == read_tag[l]);
        lane_we_hit[l][s]  <= (src_tag[s] == read_tag[l]);
      end
      for (int r = 0; r < SEGS; r++) begin
        lane_rel_hit[l][r]  <= (release_tag_q[r] == read_tag[l]);
        lane_pair_hit[l][r] <= (read_tag[r] == read_tag[l]);
      end
      lane_ctx_hit[l] <= (ctx_tag == read_tag[l]);
      lane_ret_hit[l] <= (read_retire_tag == read_tag[l]);
    end
    for (int s = 0; s < SOURCES; s++) begin
      ret_old_hit[s] <= (last_tag[s] == read_retire_tag);
      ret_we_hit[s]  <= (src_tag[s] == read_retire_tag);
    end
    for (int r = 0; r < SEGS; r++) begin
      ret_rel_hit[r] <= (release_tag_q[r] == read_retire_tag);
    end
    ret_ctx_hit <= (ctx_tag == read_retire_tag);
  end

  // ==========================================================================
  // Retire lane, applied first
  // ==========================================================================

  tag_dyn_t         ret_cur;
  tag_dyn_t         ret_new;
  logic             ret_we;
  logic             ret_done;
  ebl_icpl_status_e ret_status;

  always_comb begin
    ret_cur = forward(
      rc_dyn,
      prev_we,
      ret_old_hit,
      prev_val,
      last_we,
      ret_we_hit,
      last_val,
      last_release,
      ret_rel_hit,
      last_ctx,
      ret_ctx_hit
    );
    ret_new = ret_cur;
    ret_we = 1'b0;
    ret_done = 1'b0;
    if (rc_valid && rc_in_range) begin
      if (ret_cur.state == TAG_ACTIVE && rc_reason == RET_STALE) begin
        // The user no longer wants the line. The tag waits for its
        // terminating completion and is then given back unquarantined.
        ret_new.drop = 1'b1;
        ret_we       = 1'b1;
      end else if (ret_cur.state == TAG_ACTIVE) begin
        ret_new.state = TAG_RETIRED;
        ret_new.err   = 1'b1;
        ret_new.term  = ret_cur.term || (rc_reason == RET_CANCEL);
        ret_we        = 1'b1;
        ret_done      = 1'b1;
      end else if (ret_cur.state == TAG_COMPLETE && !rc_internal && rc_reason == RET_FLR) begin
        // A function reset answers a complete chunk SLVERR. A timeout of a
        // complete tag is ignored, because every tag of a burst expires at
        // the same age and the chunk keeps the outcome of its own read.
        ret_new.err = 1'b1;
        ret_we      = 1'b1;
      end
    end
    ret_status = (rc_reason == RET_TIMEOUT) ? ICPL_TIMEOUT : ICPL_FLUSH;
  end

  // ==========================================================================
  // Completion lanes, lane 0 before lane 1
  // ==========================================================================

  logic                                              cont_accept_q;
  logic                                              cont_write_q;
  tag_dyn_t         [SEGS-1:0]                       lane_cur;
  tag_dyn_t         [SEGS-1:0]                       lane_new;
  logic             [SEGS-1:0]                       lane_we;
  logic             [SEGS-1:0]                       lane_done;
  ebl_icpl_status_e [SEGS-1:0]                       lane_status;
  logic             [SEGS-1:0]                       lane_accept_out;
  logic             [SEGS-1:0]                       lane_write_out;
  logic             [SEGS-1:0][1:0]                  lane_write;
  logic             [SEGS-1:0][1:0][BLK_INDEX_W-1:0] lane_write_idx;
  logic             [SEGS-1:0]                       lane_event;
  ebl_err_code_e    [SEGS-1:0]                       lane_code;

  always_comb begin
    logic accept_in;
    logic write_in;

    accept_in = cont_accept_q;
    write_in  = cont_write_q;
    lane_new  = '0;
    lane_we   = '0;

    for (int l = 0; l < SEGS; l++) begin
      logic                 tag_ok;
      logic                 takes;
      logic                 may_write;
      logic                 retire_bad;
      logic [BLK_SUM_W-1:0] main_index;
      logic [BLK_SUM_W-1:0] extra_index;

      // Same-tag merge
      lane_cur[l] = forward(
        c_dyn[l],
        prev_we,
        lane_old_hit[l],
        prev_val,
        last_we,
        lane_we_hit[l],
        last_val,
        last_release,
        lane_rel_hit[l],
        last_ctx,
        lane_ctx_hit[l]
      );
      if (ret_we && lane_ret_hit[l]) begin
        lane_cur[l] = ret_new;
      end
      for (int p = 0; p < l; p++) begin
        if (lane_we[p] && lane_pair_hit[l][p]) begin
          lane_cur[l] = lane_new[p];
        end
      end

      lane_new[l]        = lane_cur[l];
      lane_we[l]         = 1'b0;
      lane_done[l]       = 1'b0;
      lane_status[l]     = ICPL_OK;
      lane_event[l]      = 1'b0;
      lane_code[l]       = ERR_NONE;
      lane_write[l]      = '0;
      lane_write_idx[l]  = '0;
      lane_accept_out[l] = 1'b0;
      lane_write_out[l]  = 1'b0;
      takes              = 1'b0;
      may_write          = 1'b0;
      retire_bad         = 1'b0;
      tag_ok             = c_in_range[l] && (lane_cur[l].state == TAG_ACTIVE) && c_rid_ok[l];

      if (c_valid[l] && c_first[l]) begin
        if (!tag_ok) begin
          lane_event[l] = 1'b1;
          lane_code[l]  = ERR_CPL_UNEXPECT;
        end else if (c_status[l] != CPL_SC) begin
          // Reserved status values count as UR.
          retire_bad    = 1'b1;
          lane_event[l] = 1'b1;
          if (c_status[l] == CPL_CA) begin
            lane_code[l]   = ERR_CPL_CA;
            lane_status[l] = ICPL_CA;
          end else if (c_status[l] == CPL_CRS) begin
            lane_code[l]   = ERR_CPL_CRS;
            lane_status[l] = ICPL_BAD;
          end else begin
            lane_code[l]   = ERR_CPL_UR;
            lane_status[l] = ICPL_UR;
          end
          lane_new[l].term = (c_status[l] != CPL_CRS);
        end else if ((c_malformed[l] && c_last[l]) || !c_place_ok[l] ||
                     ((c_claim[l] & lane_cur[l].received) != '0)) begin
          retire_bad     = 1'b1;
          lane_event[l]  = 1'b1;
          lane_code[l]   = ERR_CPL_BAD;
          lane_status[l] = ICPL_BAD;
        end else if (c_poisoned[l]) begin
          retire_bad       = 1'b1;
          lane_event[l]    = 1'b1;
          lane_code[l]     = ERR_CPL_POISONED;
          lane_status[l]   = ICPL_POISON;
          lane_new[l].term = ((lane_cur[l].received | c_claim[l]) == c_expect[l]);
        end else begin
          takes                = 1'b1;
          may_write            = 1'b1;
          lane_new[l].received = lane_cur[l].received | c_claim[l];
          lane_we[l]           = 1'b1;
        end
      end else if (c_valid[l]) begin
        if (accept_in && lane_cur[l].state == TAG_ACTIVE) begin
          if (c_last[l] && c_malformed[l]) begin
            retire_bad     = 1'b1;
            lane_event[l]  = 1'b1;
            lane_code[l]   = ERR_CPL_BAD;
            lane_status[l] = ICPL_BAD;
          end else begin
            takes     = 1'b1;
            may_write = write_in;
          end
        end
      end

      if (retire_bad) begin
        lane_new[l].state = TAG_RETIRED;
        lane_new[l].err   = 1'b1;
        lane_we[l]        = 1'b1;
        lane_done[l]      = 1'b1;
      end

      // The last piece of a completion that fills the map finishes the tag.
      if (takes && c_last[l] && lane_new[l].received == c_expect[l]) begin
        lane_new[l].state = TAG_COMPLETE;
        lane_new[l].term  = 1'b1;
        lane_we[l]        = 1'b1;
        lane_done[l]      = 1'b1;
      end

      // Piece k completes block k of the completion. The last piece may also
      // hold the whole of the next block.
      main_index  = BLK_SUM_W'(c_first_blk[l]) + BLK_SUM_W'(c_piece[l]);
      extra_index = main_index + BLK_SUM_W'(1);
      if (takes && may_write && !c_internal[l]) begin
        lane_write[l][0] = (CPL_PIECES_W'(c_piece[l]) < c_pieces[l])
            && (main_index < BLK_SUM_W'(CHUNK_MAX_BLKS));
        lane_write[l][1] = c_last[l] && c_extra[l]
            && (CPL_PIECES_W'(c_piece[l]) + CPL_PIECES_W'(1) == c_pieces[l])
            && (extra_index < BLK_SUM_W'(CHUNK_MAX_BLKS));
      end
      lane_write_idx[l][0] = main_index[BLK_INDEX_W-1:0];
      lane_write_idx[l][1] = extra_index[BLK_INDEX_W-1:0];

      lane_accept_out[l] = takes && !c_last[l];
      lane_write_out[l] = takes && may_write && !c_last[l]
          && (CPL_PIECES_W'(c_piece[l]) + CPL_PIECES_W'(1) < c_pieces[l]);

      if (c_valid[l]) begin
        accept_in = lane_accept_out[l];
        write_in  = lane_write_out[l];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cont_accept_q <= 1'b0;
      cont_write_q  <= 1'b0;
    end else if (c_valid[1]) begin
      cont_accept_q <= lane_accept_out[1];
      cont_write_q  <= lane_write_out[1];
    end else if (c_valid[0]) begin
      cont_accept_q <= lane_accept_out[0];
      cont_write_q  <= lane_write_out[0];
    end
  end

  // ==========================================================================
  // State update
  // ==========================================================================

  always_comb begin
    src_we[SRC_RETIRE]  = ret_we;
    src_tag[SRC_RETIRE] = rc_tag;
    src_val[SRC_RETIRE] = ret_new;
    for (int l = 0; l < SEGS; l++) begin
      src_we[l+1]  = lane_we[l];
      src_tag[l+1] = c_tag[l];
      src_val[l+1] = lane_new[l];
    end
  end

  // The group of sixteen tags that each source writes is decoded from the
  // read stage two cycles ahead, so each write enable drives one gate per
  // group instead of every entry.
  logic [SOURCES-1:0][GROUPS-1:0] src_group;
  logic [SOURCES-1:0][GROUPS-1:0] last_group;
  logic [SOURCES-1:0][GROUPS-1:0] group_we;

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      src_group[SRC_RETIRE][g] <= (32'(read_retire_tag >> GROUP_SHIFT) == g);
      for (int l = 0; l < SEGS; l++) begin
        src_group[l+1][g] <= (32'(read_tag[l] >> GROUP_SHIFT) == g);
      end
    end
    last_group <= src_group;
  end

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      group_we[s] = last_group[s] & {GROUPS{last_we[s]}};
    end
  end

  // A new allocation wins over a release, and both over the registered
  // completion and retire writes, whose later source already holds the
  // merged value. A retire write that lands just after its tag's release
  // leaves a state that is not active, which the next allocation replaces.
  // Every entry decodes its own write enables, so the state stays a flop
  // array and never a memory.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < CTX_DEPTH; t++) begin
        dyn_q[t] <= '0;
      end
    end else begin
      for (int t = 0; t < CTX_DEPTH; t++) begin
        tag_dyn_t value;
        value = dyn_q[t];
        for (int s = 0; s < SOURCES; s++) begin
          if (group_we[s][t>>GROUP_SHIFT] && last_tag[s][GROUP_SHIFT-1:0] == GROUP_SHIFT'(t)) begin
            value = last_val[s];
          end
        end
        for (int l = 0; l < SEGS; l++) begin
          if (release_q[l] && release_tag_q[l] == CTX_IDX_W'(t)) begin
            value.state = TAG_FREE;
          end
        end
        if (ctx_valid && ctx_tag == CTX_IDX_W'(t)) begin
          value = DYN_FRESH;
        end
        dyn_q[t] <= value;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_we      <= '0;
      prev_we      <= '0;
      last_release <= '0;
      last_ctx     <= 1'b0;
    end else begin
      last_we      <= src_we;
      prev_we      <= last_we;
      last_release <= release_q;
      last_ctx     <= ctx_valid;
    end
  end

  always_ff @(posedge clk) begin
    last_tag <= src_tag;
    last_val <= src_val;
    prev_val <= last_val;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_write     <= '0;
      d_err_valid <= '0;
      d_done      <= '0;
      d_timeout   <= 1'b0;
    end else begin
      d_write     <= lane_write;
      d_err_valid <= lane_event;
      d_done      <= {lane_done, ret_done};
      d_timeout   <= ret_done && (rc_reason == RET_TIMEOUT);
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < SEGS; l++) begin
      for (int k = 0; k < 2; k++) begin
        d_write_block[l][k] <= c_blocks[l][lane_write_idx[l][k]];
      end
      d_err_code[l] <= lane_code[l];
      d_err_func[l] <= (lane_code[l] == ERR_CPL_UNEXPECT) ? c_rid_func[l] : c_func[l];
      d_err_hdr[l]  <= c_raw_hdr[l];
    end

    d_timeout_func                <= rc_func;
    d_timeout_tag                 <= TAG_W'(rc_tag);
    d_done_internal[SRC_RETIRE]   <= rc_internal;
    d_done_slot[SRC_RETIRE]       <= rc_slot;
    d_done_itag[SRC_RETIRE]       <= rc_tag[ITAG_W-1:0];
    d_done_status[SRC_RETIRE]     <= ret_status;
    d_done_silent[SRC_RETIRE]     <= ret_cur.drop || (rc_reason == RET_CANCEL);
    d_done_quarantine[SRC_RETIRE] <= !ret_new.term;
    d_done_dest[SRC_RETIRE]       <= rc_dest;
    d_done_func[SRC_RETIRE]       <= rc_func;
    for (int l = 0; l < SEGS; l++) begin
      d_done_internal[l+1]   <= c_internal[l];
      d_done_slot[l+1]       <= c_slot[l];
      d_done_itag[l+1]       <= c_tag[l][ITAG_W-1:0];
      d_done_status[l+1]     <= lane_status[l];
      d_done_silent[l+1]     <= lane_new[l].drop;
      d_done_quarantine[l+1] <= (lane_new[l].state == TAG_RETIRED) && !lane_new[l].term;
      d_done_dest[l+1]       <= c_dest[l];
      d_done_func[l+1]       <= c_func[l];
    end
  end

endmodule
