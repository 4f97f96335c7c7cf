// ============================================================================
// ebl_cpl_buf_tb_stimulus.svh : read contexts, resource pools and link model
// ============================================================================

  // ==========================================================================
  // Resource pools
  // ==========================================================================

  task automatic init_pools();
    free_slots.delete();
    free_tags.delete();
    free_itags.delete();
    for (int s = 0; s < RD_SLOTS; s++) free_slots.push_back(s);
    for (int t = 0; t < NUM_TAGS; t++) free_tags.push_back(t);
    for (int t = 0; t < ITAGS; t++) free_itags.push_back(NUM_TAGS + t);
    for (int b = 0; b < BANKS; b++) begin
      free_rows[b].delete();
      for (int r = 0; r < ROWS; r++) free_rows[b].push_back(r);
    end
    for (int t = 0; t < CTX_DEPTH; t++) begin
      t_state[t] = T_FREE;
      t_live[t]  = 0;
    end
    for (int b = 0; b < BLK_NUM; b++) blk_owned[b] = 0;
  endtask

  // a chunk takes consecutive banks from a start bank
  function automatic bit take_blocks(int n, int first_bank, output int blocks[8]);
    for (int i = 0; i < n; i++) begin
      if (free_rows[(first_bank+i)%BANKS].size() == 0) return 0;
    end
    for (int i = 0; i < n; i++) begin
      int bank = (first_bank + i) % BANKS;
      int row;
      int pick = $urandom_range(0, free_rows[bank].size() - 1);
      row = free_rows[bank][pick];
      free_rows[bank].delete(pick);
      blocks[i] = row * BANKS + bank;
      blk_owned[blocks[i]] = 1;
    end
    return 1;
  endfunction

  // ==========================================================================
  // Read context driver
  // ==========================================================================

  task automatic idle_rdctx();
    rdctx.open_valid <= 1'b0;
    rdctx.arm_valid  <= 1'b0;
    rdctx.ctx_valid  <= 1'b0;
  endtask

  initial begin
    rdctx.open_valid    = 1'b0;
    rdctx.arm_valid     = 1'b0;
    rdctx.ctx_valid     = 1'b0;
    rdctx.retire_valid  = 1'b0;
    rdctx.open_slot     = '0;
    rdctx.open_id       = '0;
    rdctx.open_len      = '0;
    rdctx.open_addr     = '0;
    rdctx.open_func     = '0;
    rdctx.arm_slot      = '0;
    rdctx.arm_chunks    = '0;
    rdctx.arm_error     = 1'b0;
    rdctx.ctx_tag       = '0;
    rdctx.ctx_internal  = 1'b0;
    rdctx.ctx_dest      = ITAG_WALK;
    rdctx.ctx_func      = '0;
    rdctx.ctx_slot      = '0;
    rdctx.ctx_chunk     = '0;
    rdctx.ctx_offset    = '0;
    rdctx.ctx_bytes     = '0;
    rdctx.ctx_addr      = '0;
    rdctx.ctx_blocks    = '0;
    rdctx.retire_tag    = '0;
    rdctx.retire_reason = RET_TIMEOUT;
  end

  // Splits one chunk into completions at random 64-byte boundaries.
  task automatic make_completions(int tag, int max_cpl_blocks, ref cpl_t list[$]);
    longint pos;
    longint chunk_end;
    pos       = t_start[tag];
    chunk_end = t_start[tag] + t_bytes[tag];
    while (pos < chunk_end) begin
      cpl_t   c;
      longint stop;
      int     blocks = $urandom_range(1, max_cpl_blocks);
      stop = ((pos >> 6) + blocks) << 6;
      if (stop > chunk_end) stop = chunk_end;
      c.tag          = tag;
      c.start        = pos;
      c.bytes_left   = int'(chunk_end - pos);
      c.len_dw       = int'(((stop - (pos & ~64'h3)) + 3) >> 2);
      c.nonce        = t_nonce[tag];
      c.kind         = K_GOOD;
      c.rid_func     = t_func[tag];
      c.gap          = 0;
      c.retire_after = 0;
      list.push_back(c);
      pos = stop;
    end
  endtask

  // Opens, reserves and arms one read. Returns 0 when it does not fit.
  task automatic issue_read(input int id, input int f, input longint addr, input int len,
                            input int mrrs, input int max_cpl_blocks, input int first_bank,
                            output int slot, ref cpl_t out[$]);
    longint burst_end;
    longint pos;
    int     chunks;
    int     tags      [32];
    int     blks      [32] [8];
    int     block_count      [32];
    longint cstart    [32];
    int     cbytes    [32];

    slot      = -1;
    burst_end = ((addr >> 7) + len + 1) << 7;
    pos       = addr;
    chunks    = 0;
    while (pos < burst_end) begin
      longint stop = ((pos / mrrs) + 1) * mrrs;
      if (stop > burst_end) stop = burst_end;
      cstart[chunks] = pos;
      cbytes[chunks] = int'(stop - pos);
      block_count[chunks]   = int'(((pos & 63) + (stop - pos) - 1) >> 6) + 1;
      chunks++;
      pos = stop;
    end

    // all or nothing, as the tag manager reserves
    begin
      int need_tags = chunks;
      if (free_slots.size() == 0 || free_tags.size() < need_tags) return;
    end
    for (int c = 0; c < chunks; c++) begin
      int fb = (first_bank >= 0) ? first_bank : $urandom_range(0, BANKS - 1);
      int got[8];
      if (!take_blocks(block_count[c], fb, got)) begin
        for (int u = 0; u < c; u++) begin
          for (int i = 0; i < block_count[u]; i++) begin
            blk_owned[blks[u][i]] = 0;
            free_rows[blks[u][i]%BANKS].push_back(blks[u][i] / BANKS);
          end
        end
        return;
      end
      blks[c] = got;
    end

    slot           = free_slots.pop_front();
    s_open[slot]   = 1;
    s_id[slot]     = id;
    s_func[slot]   = f;
    s_addr[slot]   = addr;
    s_len[slot]    = len;
    s_nonce[slot]  = $urandom;
    s_armerr[slot] = 0;
    s_chunks[slot] = chunks;
    id_queue[id].push_back(slot);

    @(posedge clk);
    rdctx.open_valid <= 1'b1;
    rdctx.open_slot  <= SLOT_W'(slot);
    rdctx.open_id    <= DMA_ID_W'(id);
    rdctx.open_len   <= AXI_LEN_W'(len);
    rdctx.open_addr  <= addr[6:0];
    rdctx.open_func  <= FUNC_W'(f);
    @(posedge clk);
    rdctx.open_valid <= 1'b0;

    for (int c = 0; c < chunks; c++) begin
      int tag = free_tags.pop_front();
      tags[c]           = tag;
      s_ctag[slot][c]   = tag;
      s_cstart[slot][c] = cstart[c];
      s_cbytes[slot][c] = cbytes[c];
      s_cresp[slot][c]  = -1;
      t_state[tag]      = T_ACTIVE;
      t_live[tag]       = 1;
      t_internal[tag]   = 0;
      t_func[tag]       = f;
      t_slot[tag]       = slot;
      t_start[tag]      = cstart[c];
      t_bytes[tag]      = cbytes[c];
      t_block_count[tag]       = block_count[c];
      t_recv[tag]       = 0;
      t_term[tag]       = 0;
      t_drop[tag]       = 0;
      t_err[tag]        = 0;
      t_nonce[tag]      = s_nonce[slot];
      t_blocks[tag]     = blks[c];
      rdctx.ctx_valid    <= 1'b1;
      rdctx.ctx_tag      <= TAG_W'(tag);
      rdctx.ctx_internal <= 1'b0;
      rdctx.ctx_dest     <= ITAG_WALK;
      rdctx.ctx_func     <= FUNC_W'(f);
      rdctx.ctx_slot     <= SLOT_W'(slot);
      rdctx.ctx_chunk    <= 5'(c);
      rdctx.ctx_offset   <= 12'(cstart[c] - addr);
      rdctx.ctx_bytes    <= 10'(cbytes[c]);
      rdctx.ctx_addr     <= cstart[c][6:0];
      for (int i = 0; i < CHUNK_MAX_BLKS; i++) begin
        rdctx.ctx_blocks[i] <= (i < block_count[c]) ? BLK_ID_W'(blks[c][i]) : '0;
      end
      @(posedge clk);
    end

    rdctx.ctx_valid  <= 1'b0;
    rdctx.arm_valid  <= 1'b1;
    rdctx.arm_slot   <= SLOT_W'(slot);
    rdctx.arm_chunks <= 6'(chunks);
    rdctx.arm_error  <= 1'b0;
    @(posedge clk);
    rdctx.arm_valid <= 1'b0;

    for (int c = 0; c < chunks; c++) begin
      make_completions(tags[c], max_cpl_blocks, out);
    end
  endtask

  task automatic issue_error_slot(input int id, input int f, input longint addr, input int len);
    int slot;
    wait (free_slots.size() > 0);
    slot           = free_slots.pop_front();
    s_open[slot]   = 1;
    s_id[slot]     = id;
    s_func[slot]   = f;
    s_addr[slot]   = addr;
    s_len[slot]    = len;
    s_armerr[slot] = 1;
    s_chunks[slot] = 0;
    id_queue[id].push_back(slot);
    @(posedge clk);
    rdctx.open_valid <= 1'b1;
    rdctx.open_slot  <= SLOT_W'(slot);
    rdctx.open_id    <= DMA_ID_W'(id);
    rdctx.open_len   <= AXI_LEN_W'(len);
    rdctx.open_addr  <= addr[6:0];
    rdctx.open_func  <= FUNC_W'(f);
    @(posedge clk);
    rdctx.open_valid <= 1'b0;
    rdctx.arm_valid  <= 1'b1;
    rdctx.arm_slot   <= SLOT_W'(slot);
    rdctx.arm_chunks <= '0;
    rdctx.arm_error  <= 1'b1;
    @(posedge clk);
    rdctx.arm_valid <= 1'b0;
  endtask

  task automatic issue_internal(input int f, input int dest, input longint line_addr,
                                output int tag, ref cpl_t out[$]);
    cpl_t c;
    tag = -1;
    if (free_itags.size() == 0) return;
    tag             = free_itags.pop_front();
    t_state[tag]    = T_ACTIVE;
    t_live[tag]     = 1;
    t_internal[tag] = 1;
    t_dest[tag]     = dest;
    t_func[tag]     = f;
    t_start[tag]    = line_addr;
    t_bytes[tag]    = 64;
    t_block_count[tag]     = 1;
    t_recv[tag]     = 0;
    t_term[tag]     = 0;
    t_drop[tag]     = 0;
    t_err[tag]      = 0;
    t_nonce[tag]    = $urandom;
    t_icpl_expect[tag] = 0;
    itag_issued.push_back(tag);
    @(posedge clk);
    rdctx.ctx_valid    <= 1'b1;
    rdctx.ctx_tag      <= TAG_W'(tag);
    rdctx.ctx_internal <= 1'b1;
    rdctx.ctx_dest     <= ebl_itag_dest_e'(dest);
    rdctx.ctx_func     <= FUNC_W'(f);
    rdctx.ctx_slot     <= '0;
    rdctx.ctx_chunk    <= '0;
    rdctx.ctx_offset   <= '0;
    rdctx.ctx_bytes    <= 10'd64;
    rdctx.ctx_addr     <= line_addr[6:0];
    rdctx.ctx_blocks   <= '0;
    @(posedge clk);
    rdctx.ctx_valid <= 1'b0;
    make_completions(tag, 1, out);
  endtask

  // ==========================================================================
  // Link model: completions into segments
  // ==========================================================================

  cpl_t cur;
  bit   cur_busy = 0;
  int   cur_piece;
  int   cur_pieces;
  int   gap_left = 0;
  bit   beat_valid = 0;
  cpl_t beat_cpl       [SEGS];
  int   beat_piece     [SEGS];
  bit   beat_lane      [SEGS];
  int   idle_percent = 10;
  bit   link_hold = 0;

  function automatic int pieces_of(cpl_t c);
    if (c.kind == K_UR || c.kind == K_CA) return 1;
    if (c.kind == K_LONG) return (c.len_dw + 15) / 16 + 2;
    return (c.len_dw + 15) / 16;
  endfunction

  // header fields as the completer wrote them, with the fault of its kind
  function automatic ebl_cpl_hdr_t header_of(cpl_t c);
    ebl_cpl_hdr_t h;
    h            = '0;
    h.completer  = 16'h0001;
    h.status     = CPL_SC;
    h.byte_count = BC_W'(c.bytes_left);
    h.requester  = rid_of(c.rid_func);
    h.tag        = TAG_W'(c.tag);
    h.lower_addr = c.start[6:0];
    h.length     = LEN_W'(c.len_dw);
    unique case (c.kind)
      K_WRONG_RID: h.requester = (c.rid_func < NF) ? rid_of(c.rid_func) : 16'hBEEF;
      K_BAD_BC:    h.byte_count = BC_W'(c.bytes_left + 64);
      K_BAD_LA:    h.lower_addr = 7'(c.start[6:0] + 7'd4);
      K_BAD_LEN:   h.length = LEN_W'(c.len_dw + 1);
      K_POISON:    h.ep = 1'b1;
      K_UR: begin
        h.status = CPL_UR;
        h.length = '0;
      end
      K_CA: begin
        h.status = CPL_CA;
        h.length = '0;
      end
      default: begin
      end
    endcase
    return h;
  endfunction

  function automatic logic [HDR_W-1:0] raw_of(ebl_cpl_hdr_t h);
    logic [HDR_W-1:0] r;
    r        = '0;
    r[31:0]  = {8'h4A, 14'd0, h.length};
    r[63:32] = {h.completer, h.status, h.bcm, h.byte_count};
    r[95:64] = {h.requester, 6'd0, h.tag[7:0], 1'b0, h.lower_addr};
    return r;
  endfunction

  function automatic logic [SEG_W-1:0] piece_data(cpl_t c, int piece);
    logic [SEG_W-1:0] d;
    longint base;
    base = (c.start & ~64'h3) + piece * 64;
    for (int i = 0; i < 64; i++) d[8*i+:8] = mem_byte(base + i, c.nonce);
    return d;
  endfunction

  // chooses the next beat; a completion continues in the next segment
  task automatic build_beat();
    beat_valid = 0;
    for (int s = 0; s < SEGS; s++) beat_lane[s] = 0;
    if (!cur_busy && (link_hold || pool.size() == 0 || $urandom_range(0, 99) < idle_percent)) begin
      return;
    end
    for (int s = 0; s < SEGS; s++) begin
      if (!cur_busy) begin
        if (gap_left > 0) begin
          gap_left--;
          continue;
        end
        if (pool.size() == 0 || link_hold) continue;
        if (ordered_link) cur = pool.pop_front();
        else begin
          int pick = $urandom_range(0, pool.size() - 1);
          cur = pool[pick];
          pool.delete(pick);
        end
        if (cur.gap > 0) begin
          gap_left = cur.gap - 1;
          cur.gap  = 0;
          pool.push_front(cur);
          continue;
        end
        cur_busy   = 1;
        cur_piece  = 0;
        cur_pieces = pieces_of(cur);
      end
      beat_lane[s]  = 1;
      beat_cpl[s]   = cur;
      beat_piece[s] = cur_piece;
      beat_valid    = 1;
      cur_piece++;
      if (cur_piece == cur_pieces) cur_busy = 0;
    end
  endtask

  task automatic drive_beat();
    cpl.valid <= '0;
    for (int s = 0; s < SEGS; s++) begin
      ebl_cpl_hdr_t h;
      cpl_t         c;
      int           np;
      if (!beat_lane[s]) continue;
      c  = beat_cpl[s];
      h  = header_of(c);
      np = pieces_of(c);
      cpl.valid[s]     <= 1'b1;
      cpl.first[s]     <= (beat_piece[s] == 0);
      cpl.last[s]      <= (beat_piece[s] == np - 1);
      cpl.malformed[s] <= (c.kind == K_MALFORMED || c.kind == K_LONG) && (beat_piece[s] == np - 1);
      cpl.piece[s]     <= 4'(beat_piece[s]);
      cpl.last_dw[s]   <= DWIDX_W'((c.len_dw - 1) % 16);
      cpl.hdr[s]       <= h;
      cpl.raw_hdr[s]   <= raw_of(h);
      cpl.data[s]      <= (c.kind == K_UR || c.kind == K_CA) ? '0 : piece_data(c, beat_piece[s]);
    end
  endtask
