// ============================================================================
// ebl_drain_invariants.svh : helper invariants of the drain proof
// ============================================================================

  // Helper invariants
  // ==========================================================================

  // Each live tag still holds the blocks of its chunk from a start position
  // on. A chunk in the FIFO behind the head holds all of them, the head those
  // of its current beat on, and the chunk whose beat went last cycle also
  // those of that beat, because their frees are on the port now.
  logic [NUM_TAGS-1:0][CHUNK_MAX_BLKS-1:0][BLK_ID_W-1:0] t_blocks;
  logic [NUM_TAGS-1:0][      BEAT_CNT_W:0]               t_from;
  logic [NUM_TAGS-1:0]                                   h_tag;
  logic                                                  h_block;
  logic                                                  h_free;
  logic                                                  h_head;

  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_blocks
    assign t_blocks[t] = t_ctx[t][BLOCKS_W-1:0];
  end

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      logic       upper;
      logic [6:0] addr;
      logic [9:0] bytes;

      addr = ctx_adr(t_ctx[t]);
      bytes = ctx_len(t_ctx[t]);
      upper = addr[6];
      t_from[t] = '0;
      if (t_phase[t] == T_ENDING) begin
        t_from[t] = {beats_of(addr, bytes) - 1'b1, 1'b0};
      end else if (head_tagged && head.tag == DMA_IDX_W'(t)) begin
        t_from[t] = {dut.beat - BEAT_CNT_W'(last_go && free_tag == DMA_IDX_W'(t)), 1'b0};
      end

      h_tag[t] = 1'b1;
      if (t_phase[t] != T_FREE) begin
        h_tag[t] = bytes != '0 && 11'(addr[5:0]) + 11'(bytes) <= 11'(CHUNK_MAX_BLKS * BLK_BYTES) &&
            32'(t_slot[t]) < SLOTS;
        for (int p = 0; p < CHUNK_MAX_BLKS; p++) begin
          if (SPAN_W'(p) < span_of(addr, bytes)) begin
            if ((BEAT_CNT_W + 1)'(p) + (BEAT_CNT_W + 1)'(upper) >= t_from[t]) begin
              if (t_blocks[t][p] == watch && (!watch_owed || watch_owner != DMA_IDX_W'(t))) begin
                h_tag[t] = 1'b0;
              end
            end
            if (p + 1 < CHUNK_MAX_BLKS && SPAN_W'(p + 1) < span_of(
                    addr, bytes
                ) && t_blocks[t][(p+1)%CHUNK_MAX_BLKS][BANK_W-1:0] !=
                    t_blocks[t][p][BANK_W-1:0] + 1'b1) begin
              h_tag[t] = 1'b0;
            end
          end
        end
        if (t_phase[t] != T_ENDING && t_phase[t] != T_FREE) begin
          if (!s_open[t_slot[t]] || s_drained[t_slot[t]] || t_chunk[t] >= s_ctx[t_slot[t]]) begin
            h_tag[t] = 1'b0;
          end
        end
        if (t_phase[t] == T_ENDING && !(release_valid && free_tag == DMA_IDX_W'(t) && last_go)) begin
          h_tag[t] = 1'b0;
        end
        if (t_phase[t] == T_WRITTEN && dut.u_drain_ctx.g_flops.mem[t] != t_ctx[t]) begin
          h_tag[t] = 1'b0;
        end
      end
    end

  end

  // the watched block, while owed, sits in its owner's remaining positions
  always_comb begin
    logic       found;
    logic [6:0] addr;
    logic [9:0] bytes;

    addr  = ctx_adr(t_ctx[watch_owner]);
    bytes = ctx_len(t_ctx[watch_owner]);
    found = 1'b0;
    for (int p = 0; p < CHUNK_MAX_BLKS; p++) begin
      if (SPAN_W'(p) < span_of(
              addr, bytes
          ) && (BEAT_CNT_W + 1)'(p) + (BEAT_CNT_W + 1)'(addr[6]) >= t_from[watch_owner] &&
              t_blocks[watch_owner][p] == watch) begin
        found = 1'b1;
      end
    end
    h_block = !watch_owed || (t_phase[watch_owner] != T_FREE && found);
  end

  // the frees on the port are the beat that went last cycle
  always_comb begin
    logic [BEAT_CNT_W-1:0] fb;
    logic [  BEAT_CNT_W:0] pos_high;
    logic [  BEAT_CNT_W:0] pos_low;
    logic [    SPAN_W-1:0] span;
    logic [           6:0] addr;
    logic [           9:0] bytes;
    logic [           1:0] present;

    fb = '0;
    pos_high = '0;
    pos_low = '0;
    span = '0;
    addr = '0;
    bytes = '0;
    present = '0;
    h_free = 1'b1;
    if (!last_go) begin
      h_free = (free == '0) && !release_valid;
    end else begin
      addr  = ctx_adr(t_ctx[free_tag]);
      bytes = ctx_len(t_ctx[free_tag]);
      span  = span_of(addr, bytes);
      if (t_phase[free_tag] == T_ENDING) begin
        fb = beats_of(addr, bytes) - 1'b1;
        h_free = release_valid && 32'(release_tag) < NUM_TAGS;
      end else begin
        fb = dut.beat - 1'b1;
        h_free = !release_valid && head_tagged && head.tag == free_tag && dut.beat != '0 &&
            t_phase[free_tag] == T_FETCHED && 32'(release_tag) < NUM_TAGS;
      end
      pos_high = {fb, 1'b0} + (BEAT_CNT_W + 1)'(!addr[6]);
      pos_low = pos_high - 1'b1;
      present[0] = !(addr[6] && fb == '0) && pos_low < (BEAT_CNT_W + 1)'(span);
      present[1] = pos_high < (BEAT_CNT_W + 1)'(span);
      if (free != present) begin
        h_free = 1'b0;
      end
      if (free[0] && free_block[0] != t_blocks[free_tag][pos_low[2:0]]) begin
        h_free = 1'b0;
      end
      if (free[1] && free_block[1] != t_blocks[free_tag][pos_high[2:0]]) begin
        h_free = 1'b0;
      end
    end

  end

  // the head's beat stays inside its chunk
  assign h_head = (dut.cf_empty ? dut.beat == '0 : dut.beat < head.beats) && dut.f_state != 2'd3;

  // FIFO entries by their place in storage
  logic   [3:0]             sf_in;
  logic   [3:0]             cf_in;
  logic   [3:0]             r_in;
  logic   [3:0][       1:0] cf_rel;
  logic   [3:0][PICK_W-1:0] sf_entry;
  chunk_t [3:0]             cf_entry;
  logic   [3:0][  SLOT_W:0] r_mark;

  for (genvar i = 0; i < 4; i++) begin : g_entry
    assign cf_rel[i]   = 2'(2'(i) - dut.u_chunk_fifo.rd_ptr);
    assign sf_in[i]    = 3'(2'(2'(i) - dut.u_slot_fifo.rd_ptr)) < dut.u_slot_fifo.count;
    assign cf_in[i]    = 3'(cf_rel[i]) < dut.u_chunk_fifo.count;
    assign r_in[i]     = 3'(2'(2'(i) - dut.u_r_fifo.rd_ptr)) < dut.u_r_fifo.count;
    assign sf_entry[i] = dut.u_slot_fifo.entries[i];
    assign cf_entry[i] = dut.u_chunk_fifo.entries[i];
    assign r_mark[i]   = dut.u_r_fifo.entries[i][FUNC_W+:SLOT_W+1];
  end

  // Fetch side: slots move from waiting through the slot FIFO and the
  // fetcher to fetched, and their tags from written to fetched in chunk
  // order, with the link RAMs and their read registers holding the list.
  logic [   SLOTS-1:0] h_slot;
  logic [         3:0] h_fifo;
  logic [NUM_TAGS-1:0] h_chunk;

  always_comb begin
    logic [5:0] index;

    index = dut.f_chunks - dut.f_left;
    h_fifo[0] = dut.u_chunk_fifo.count <= 3'd4 &&
        dut.u_chunk_fifo.wr_ptr == dut.u_chunk_fifo.rd_ptr + 2'(dut.u_chunk_fifo.count);
    h_fifo[1] = dut.u_slot_fifo.count <= 3'd4 &&
        dut.u_slot_fifo.wr_ptr == dut.u_slot_fifo.rd_ptr + 2'(dut.u_slot_fifo.count);
    h_fifo[2] = dut.u_r_fifo.count <= 3'(R_DEPTH) &&
        dut.u_r_fifo.wr_ptr == dut.u_r_fifo.rd_ptr + 2'(dut.u_r_fifo.count);
    h_fifo[2] = h_fifo[2] &&
        dut.r_used == 3'(dut.u_r_fifo.count) + 3'(dut.p1_valid) + 3'(dut.p2_valid) &&
        dut.r_used <= 3'(R_DEPTH);
    h_fifo[1] = h_fifo[1] && (!prev_pick_ready || dut.u_slot_fifo.count <= 3'd3) &&
        (dut.f_state == F_IDLE || 32'(dut.f_slot) < SLOTS) &&
        (!(dut.p1_valid && dut.p1_last) || 32'(dut.p1_slot) < SLOTS) &&
        (!(dut.p2_valid && dut.p2_last) || 32'(dut.p2_slot) < SLOTS) &&
        (!slot_free_valid || 32'(slot_free) < SLOTS);
    for (int i = 0; i < 4; i++) begin
      logic [PICK_W-1:0] entry;
      entry = sf_entry[i];
      if (sf_in[i] && 32'(entry[PICK_W-1-:SLOT_W]) >= SLOTS) begin
        h_fifo[1] = 1'b0;
      end
    end
    for (int i = 0; i < R_DEPTH; i++) begin
      logic [SLOT_W:0] entry;
      entry = r_mark[i];
      if (r_in[i] && entry[SLOT_W] && 32'(entry[SLOT_W-1:0]) >= SLOTS) begin
        h_fifo[2] = 1'b0;
      end
    end
    h_fifo[3] = !prev_valid || dut.last_ctx_tag == prev_tag;
    if (prev_valid && s_open[prev_slot] && !s_armed[prev_slot] && s_ctx[prev_slot] != '0) begin
      if (t_phase[prev_tag] != T_WRITTEN || t_slot[prev_tag] != prev_slot ||
          t_chunk[prev_tag] + 1'b1 != s_ctx[prev_slot]) begin
        h_fifo[3] = 1'b0;
      end
    end

    for (int s = 0; s < SLOTS; s++) begin
      logic [2:0] written;
      logic [2:0] queued;
      logic [2:0] lasts;
      logic [2:0] marks;
      logic       fetching;

      fetching  = dut.f_state != F_IDLE && dut.f_slot == SLOT_W'(s);
      h_slot[s] = 1'b1;

      written   = '0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (t_phase[t] == T_WRITTEN && t_slot[t] == SLOT_IDX_W'(s)) begin
          written = written + 1'b1;
          if (s_stage[s] == S_FETCH && dut.f_state == F_FETCH && t_chunk[t] < index) begin
            h_slot[s] = 1'b0;
          end
          if (t_chunk[t] == '0 && dut.u_first_tag.g_flops.mem[s] != DMA_IDX_W'(t)) begin
            h_slot[s] = 1'b0;
          end
        end
        if (t_phase[t] == T_FETCHED && t_slot[t] == SLOT_IDX_W'(s) && s_stage[s] == S_FETCH &&
            dut.f_state == F_FETCH && t_chunk[t] >= index) begin
          h_slot[s] = 1'b0;
        end
      end

      queued = '0;
      for (int i = 0; i < 4; i++) begin
        logic [PICK_W-1:0] entry;
        entry = sf_entry[i];
        if (sf_in[i] && entry[PICK_W-1-:SLOT_W] == SLOT_W'(s)) begin
          queued = queued + 1'b1;
          if (entry[6:1] != s_ctx[s] || (entry[0] && s_ctx[s] != '0)) begin
            h_slot[s] = 1'b0;
          end
        end
      end

      lasts = '0;
      for (int i = 0; i < 4; i++) begin
        chunk_t entry;
        entry = cf_entry[i];
        if (cf_in[i] && entry.slot == SLOT_W'(s)) begin
          if (!s_open[s] || s_drained[s] || s_stage[s] < S_FETCH) begin
            h_slot[s] = 1'b0;
          end
          if (entry.last_chunk) begin
            lasts = lasts + 1'b1;
          end
        end
      end

      marks = 3'(dut.p1_valid && dut.p1_last && dut.p1_slot == SLOT_W'(s)) +
          3'(dut.p2_valid && dut.p2_last && dut.p2_slot == SLOT_W'(s)) +
          3'(slot_free_valid && slot_free == SLOT_W'(s));
      for (int i = 0; i < R_DEPTH; i++) begin
        logic [SLOT_W:0] entry;
        entry = r_mark[i];
        if (r_in[i] && entry == {1'b1, SLOT_W'(s)}) begin
          marks = marks + 1'b1;
        end
      end

      if (queued != 3'(s_stage[s] == S_QUEUED) || fetching != (s_stage[s] == S_FETCH)) begin
        h_slot[s] = 1'b0;
      end
      if (marks != 3'(s_open[s] && s_drained[s])) begin
        h_slot[s] = 1'b0;
      end
      if (s_drained[s] && s_stage[s] != S_FETCHED) begin
        h_slot[s] = 1'b0;
      end
      if ((s_stage[s] != S_WAIT) != s_armed[s] || (!s_open[s] && s_armed[s] && !s_drained[s])) begin
        h_slot[s] = 1'b0;
      end
      if (s_open[s] && s_stage[s] == S_FETCHED && lasts != 3'(!s_drained[s])) begin
        h_slot[s] = 1'b0;
      end
      if (s_stage[s] != S_FETCHED && lasts != '0) begin
        h_slot[s] = 1'b0;
      end
      if (s_stage[s] != S_FETCH && s_stage[s] != S_FETCHED && 6'(written) != s_ctx[s] && s_open[s]) begin
        h_slot[s] = 1'b0;
      end
      if (s_stage[s] == S_FETCHED && written != '0) begin
        h_slot[s] = 1'b0;
      end
      if (fetching) begin
        if (dut.f_chunks != s_ctx[s] || (dut.f_error && s_ctx[s] != '0)) begin
          h_slot[s] = 1'b0;
        end
        if (dut.f_state == F_INFO && 6'(written) != s_ctx[s]) begin
          h_slot[s] = 1'b0;
        end
        if (dut.f_state == F_INFO && !dut.f_error && s_ctx[s] != '0) begin
          for (int t = 0; t < NUM_TAGS; t++) begin
            if (t_phase[t] == T_WRITTEN && t_slot[t] == SLOT_IDX_W'(s) && t_chunk[t] == '0 &&
                dut.first_tag != DMA_IDX_W'(t)) begin
              h_slot[s] = 1'b0;
            end
          end
        end
        if (dut.f_state == F_FETCH) begin
          if (dut.f_left == '0 || dut.f_left > dut.f_chunks || 6'(written) != dut.f_left) begin
            h_slot[s] = 1'b0;
          end
          if (t_phase[dut.f_tag] != T_WRITTEN || t_slot[dut.f_tag] != SLOT_IDX_W'(s) ||
              t_chunk[dut.f_tag] != index || dut.chunk_ctx != t_ctx[dut.f_tag]) begin
            h_slot[s] = 1'b0;
          end
          for (int t = 0; t < NUM_TAGS; t++) begin
            if (dut.f_left != 6'd1 && t_phase[t] == T_WRITTEN && t_slot[t] == SLOT_IDX_W'(s) &&
                t_chunk[t] == index + 1'b1 && dut.next_tag != DMA_IDX_W'(t)) begin
              h_slot[s] = 1'b0;
            end
          end
        end
      end
    end

    // chunks of one slot are written, fetched and queued in order
    for (int t = 0; t < NUM_TAGS; t++) begin
      logic [2:0] copies;

      h_chunk[t] = 1'b1;
      for (int u = 0; u < NUM_TAGS; u++) begin
        if (u != t && (t_phase[t] == T_WRITTEN || t_phase[t] == T_FETCHED) &&
            (t_phase[u] == T_WRITTEN || t_phase[u] == T_FETCHED) && t_slot[t] == t_slot[u]) begin
          if (t_chunk[t] == t_chunk[u]) begin
            h_chunk[t] = 1'b0;
          end
          if (t_phase[t] == T_WRITTEN && t_phase[u] == T_WRITTEN &&
              t_chunk[u] == t_chunk[t] + 1'b1 && dut.u_next_tag.g_flops.mem[t] != DMA_IDX_W'(u)) begin
            h_chunk[t] = 1'b0;
          end
          if (t_phase[t] == T_WRITTEN && t_phase[u] == T_FETCHED && t_chunk[t] < t_chunk[u]) begin
            h_chunk[t] = 1'b0;
          end
        end
      end

      copies = '0;
      for (int i = 0; i < 4; i++) begin
        chunk_t entry;
        entry = cf_entry[i];
        if (cf_in[i] && !entry.slot_error && entry.tag == DMA_IDX_W'(t)) begin
          copies = copies + 1'b1;
          if (entry.blocks != t_blocks[t] || entry.blocks_used != span_of(
                  ctx_adr(t_ctx[t]), ctx_len(t_ctx[t])
              ) || entry.upper != ctx_adr(
                  t_ctx[t]
              ) [6] || entry.beats != beats_of(
                  ctx_adr(t_ctx[t]), ctx_len(t_ctx[t])
              ) || entry.slot != SLOT_W'(t_slot[t]) ||
                  entry.last_chunk != (t_chunk[t] + 1'b1 == s_ctx[t_slot[t]])) begin
            h_chunk[t] = 1'b0;
          end
          // later entries of the same slot hold later chunks
          for (int j = 0; j < 4; j++) begin
            chunk_t other;
            other = cf_entry[j];
            if (cf_rel[j] > cf_rel[i] && cf_in[j] && other.slot == entry.slot &&
                (other.slot_error || t_chunk[other.tag] <= t_chunk[t] || entry.last_chunk)) begin
              h_chunk[t] = 1'b0;
            end
          end
        end
      end
      if (copies != 3'(t_phase[t] == T_FETCHED)) begin
        h_chunk[t] = 1'b0;
      end
    end

    // slot error entries carry no blocks and end their slot
    for (int i = 0; i < 4; i++) begin
      chunk_t entry;
      entry = cf_entry[i];
      if (cf_in[i] && entry.slot_error) begin
        if (entry.blocks_used != '0 || !entry.last_chunk || entry.beats == '0 ||
            32'(entry.slot) >= SLOTS || s_ctx[SLOT_IDX_W'(entry.slot)] != '0) begin
          h_fifo[0] = 1'b0;
        end
      end
      if (cf_in[i] && 32'(entry.slot) >= SLOTS) begin
        h_fifo[0] = 1'b0;
      end
    end
  end

  h_tags :
  assert property (@(posedge clk) !(rst_n && started) || &h_tag);
  h_blocks :
  assert property (@(posedge clk) !(rst_n && started) || h_block);
  h_frees :
  assert property (@(posedge clk) !(rst_n && started) || h_free);
  h_heads :
  assert property (@(posedge clk) !(rst_n && started) || h_head);
  h_slots :
  assert property (@(posedge clk) !(rst_n && started) || &h_slot);
  h_fifos :
  assert property (@(posedge clk) !(rst_n && started) || &h_fifo);
  h_chunks :
  assert property (@(posedge clk) !(rst_n && started) || &h_chunk);

  // ==========================================================================
