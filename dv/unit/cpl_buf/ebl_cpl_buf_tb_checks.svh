// ============================================================================
// ebl_cpl_buf_tb_checks.svh : reference model, link driver and output checks
// ============================================================================

  // ==========================================================================
  // Reference checks of one piece, in the buffer's order
  // ==========================================================================

  bit cont_ok = 0;

  function automatic int blocks_of(cpl_t c);
    longint first_rel;
    longint last_rel;
    longint stop;
    int     mask = 0;
    stop = c.start + c.len_dw * 4 - (c.start & 3);
    if (stop > t_start[c.tag] + t_bytes[c.tag]) stop = t_start[c.tag] + t_bytes[c.tag];
    first_rel = ((c.start >> 6) - (t_start[c.tag] >> 6));
    last_rel  = (((stop - 1) >> 6) - (t_start[c.tag] >> 6));
    for (longint b = first_rel; b <= last_rel; b++) mask |= (1 << b);
    return mask;
  endfunction

  function automatic int rid_func_of(cpl_t c);
    if (c.kind == K_WRONG_RID && c.rid_func >= NF) return 0;
    return c.rid_func;
  endfunction

  task automatic expect_event(int lane, ebl_err_code_e code, int f, cpl_t c);
    expect_code[lane].push_back(int'(code));
    expect_func[lane].push_back(f);
    expect_hdr[lane].push_back(raw_of(header_of(c)));
  endtask

  task automatic retire_ref(int tag, bit term);
    t_state[tag] = T_RETIRED;
    t_err[tag]   = 1;
    t_term[tag]  = term;
  endtask

  task automatic model_piece(int lane, cpl_t c, int piece);
    int np = pieces_of(c);
    bit first = (piece == 0);
    bit last = (piece == np - 1);
    int tag = c.tag;
    bit outstanding;
    int all;

    outstanding = (tag < CTX_DEPTH) && (t_state[tag] == T_ACTIVE) && (c.kind != K_WRONG_RID) &&
        (c.kind != K_UNEXP_TAG);
    if (first) begin
      cont_ok = 0;
      if (!outstanding) begin
        expect_event(lane, ERR_CPL_UNEXPECT, rid_func_of(c), c);
        return;
      end
      all = (1 << t_block_count[tag]) - 1;
      unique case (c.kind)
        K_UR: begin
          expect_event(lane, ERR_CPL_UR, t_func[tag], c);
          retire_ref(tag, 1);
          t_icpl_status[tag] = ICPL_UR;
          return;
        end
        K_CA: begin
          expect_event(lane, ERR_CPL_CA, t_func[tag], c);
          retire_ref(tag, 1);
          t_icpl_status[tag] = ICPL_CA;
          return;
        end
        K_BAD_BC, K_BAD_LA, K_BAD_LEN: begin
          expect_event(lane, ERR_CPL_BAD, t_func[tag], c);
          retire_ref(tag, 0);
          t_icpl_status[tag] = ICPL_BAD;
          return;
        end
        default: begin
        end
      endcase
      if (((c.kind == K_MALFORMED || c.kind == K_LONG) && last) || (blocks_of(
              c
          ) & t_recv[tag]) != 0) begin
        expect_event(lane, ERR_CPL_BAD, t_func[tag], c);
        retire_ref(tag, 0);
        t_icpl_status[tag] = ICPL_BAD;
        return;
      end
      if (c.kind == K_POISON) begin
        expect_event(lane, ERR_CPL_POISONED, t_func[tag], c);
        retire_ref(tag, (t_recv[tag] | blocks_of(c)) == all);
        t_icpl_status[tag] = ICPL_POISON;
        return;
      end
      t_recv[tag] |= blocks_of(c);
      cont_ok = !last;
    end else begin
      if (!cont_ok || t_state[tag] != T_ACTIVE) begin
        cont_ok = 0;
        return;
      end
      cont_ok = !last;
      if (last && (c.kind == K_MALFORMED || c.kind == K_LONG)) begin
        expect_event(lane, ERR_CPL_BAD, t_func[tag], c);
        retire_ref(tag, 0);
        t_icpl_status[tag] = ICPL_BAD;
        return;
      end
    end
    all = (1 << t_block_count[tag]) - 1;
    if (last && t_recv[tag] == all) begin
      t_state[tag]   = T_COMPLETE;
      t_term[tag]    = 1;
      t_icpl_status[tag] = ICPL_OK;
    end
  endtask

  // A timeout of a tag whose data is all in changes nothing, a function
  // reset still answers its chunk SLVERR. A drop only marks the line
  // unwanted, and a cancelled tag leaves without quarantine.
  task automatic model_retire(int tag, ebl_retire_e why);
    if (t_state[tag] == T_ACTIVE && why == RET_STALE) begin
      t_drop[tag] = 1;
    end else if (t_state[tag] == T_ACTIVE) begin
      retire_ref(tag, why == RET_CANCEL);
      t_icpl_status[tag] = (why == RET_TIMEOUT) ? ICPL_TIMEOUT : (why == RET_FLR) ? ICPL_FLUSH : -1;
      if (why == RET_TIMEOUT) begin
        expect_timeout_func.push_back(t_func[tag]);
        expect_timeout_tag.push_back(tag);
      end
    end else if (t_state[tag] == T_COMPLETE && !t_internal[tag] && why == RET_FLR) begin
      t_err[tag] = 1;
    end
  endtask

  // ==========================================================================
  // Link and retire driver
  // ==========================================================================

  initial begin
    cpl.valid = '0;
    cpl.first = '0;
    cpl.last = '0;
    cpl.malformed = '0;
    cpl.piece = '0;
    cpl.last_dw = '0;
    cpl.hdr = '0;
    cpl.raw_hdr = '0;
    cpl.data = '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl.valid <= '0;
      rdctx.retire_valid <= 1'b0;
      beat_valid = 0;
    end else begin
      // the buffer takes the retire lane ahead of the lanes of the same cycle
      if (rdctx.retire_valid) begin
        model_retire(int'(rdctx.retire_tag), rdctx.retire_reason);
      end
      rdctx.retire_valid <= 1'b0;
      if (retire_q.size() > 0) begin
        rdctx.retire_valid  <= 1'b1;
        rdctx.retire_tag    <= TAG_W'(retire_q.pop_front());
        rdctx.retire_reason <= retire_why.pop_front();
      end

      if (beat_valid && cpl.ready) begin
        for (int s = 0; s < SEGS; s++) begin
          if (beat_lane[s]) begin
            model_piece(s, beat_cpl[s], beat_piece[s]);
            if (beat_cpl[s].retire_after != 0 && beat_piece[s] == pieces_of(beat_cpl[s]) - 1) begin
              retire_q.push_back(beat_cpl[s].tag);
              retire_why.push_back(RET_TIMEOUT);
            end
          end
        end
        beat_valid = 0;
      end
      if (!beat_valid) begin
        build_beat();
        drive_beat();
      end
    end
  end

  // ==========================================================================
  // R channel: order per ID, no interleaving, data and response
  // ==========================================================================

  int rready_percent = 100;
  int r_slot = -1;
  int r_beat = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      axi.rready <= 1'b0;
    end else begin
      axi.rready <= ($urandom_range(0, 99) < rready_percent);
    end
  end

  task automatic check_r_beat();
    int     id = int'(axi.rid);
    int     slot;
    longint base;
    int     chunk = -1;
    bit     okay;

    beats_seen++;
    if (r_slot < 0) begin
      if (id_queue[id].size() == 0) begin
        fail($sformatf("R beat for ID %0d with no open read", id));
        return;
      end
      r_slot = id_queue[id][0];
      r_beat = 0;
    end
    slot = r_slot;
    if (id != s_id[slot]) begin
      fail($sformatf("R beat of ID %0d inside the burst of ID %0d", id, s_id[slot]));
      return;
    end
    base = ((s_addr[slot] >> 7) + r_beat) << 7;
    okay = 0;
    if (!s_armerr[slot]) begin
      for (int c = 0; c < s_chunks[slot]; c++) begin
        longint lo = s_cstart[slot][c];
        longint hi = lo + s_cbytes[slot][c];
        if (hi > base && lo < base + 128) chunk = c;
      end
      if (chunk < 0) begin
        fail($sformatf("R beat %0d of slot %0d outside every chunk", r_beat, slot));
      end else if (s_cresp[slot][chunk] >= 0) begin
        okay = (s_cresp[slot][chunk] == 1);
      end else begin
        int tag = s_ctag[slot][chunk];
        if (t_state[tag] == T_ACTIVE) begin
          fail($sformatf("slot %0d beat %0d sent before tag %0d finished", slot, r_beat, tag));
        end
        okay = (t_state[tag] == T_COMPLETE) && !t_err[tag];
      end
    end
    if (axi.rresp != (okay ? AXI_OKAY : AXI_SLVERR)) begin
      fail($sformatf(
           "slot %0d beat %0d: RRESP %0d, expected %0d",
           slot,
           r_beat,
           axi.rresp,
           okay ? AXI_OKAY : AXI_SLVERR
           ));
    end
    if (okay) begin
      for (int i = 0; i < 128; i++) begin
        longint a = base + i;
        if (a >= s_addr[slot] && axi.rdata[8*i+:8] !== mem_byte(a, s_nonce[slot])) begin
          fail($sformatf(
               "slot %0d beat %0d byte %0d: %02h, expected %02h",
               slot,
               r_beat,
               i,
               axi.rdata[8*i+:8],
               mem_byte(
                   a, s_nonce[slot]
               )
               ));
          break;
        end
      end
    end
    if (axi.rlast != (r_beat == s_len[slot])) begin
      fail($sformatf(
           "slot %0d: RLAST %0d on beat %0d of %0d", slot, axi.rlast, r_beat, s_len[slot] + 1));
    end
    r_beat++;
    if (axi.rlast) begin
      void'(id_queue[id].pop_front());
      r_slot = -1;
      bursts_done++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && axi.rvalid && axi.rready) check_r_beat();
  end

  // ==========================================================================
  // Releases, frees and slots given back
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < SEGS; k++) begin
        if (rdctx.release_valid[k]) begin
          automatic int tag = int'(rdctx.release_tag[k]);
          automatic bit expect_quarantine;
          if (tag >= CTX_DEPTH || !t_live[tag]) begin
            fail($sformatf("release of tag %0d that is not allocated", tag));
          end else begin
            if (t_state[tag] == T_ACTIVE)
              fail($sformatf("tag %0d released while outstanding", tag));
            expect_quarantine = (t_state[tag] == T_RETIRED) && !t_term[tag];
            if (rdctx.release_quarantine[k] != expect_quarantine) begin
              fail($sformatf(
                   "tag %0d released with quarantine %0d, expected %0d",
                   tag,
                   rdctx.release_quarantine[k],
                   expect_quarantine
                   ));
            end
            if (!t_internal[tag]) begin
              for (int c = 0; c < s_chunks[t_slot[tag]]; c++) begin
                if (s_ctag[t_slot[tag]][c] == tag) begin
                  s_cresp[t_slot[tag]][c] = (t_state[tag] == T_COMPLETE) && !t_err[tag];
                end
              end
            end
            t_live[tag]  = 0;
            t_state[tag] = T_FREE;
            if (rdctx.release_quarantine[k]) begin
              quarantine_tag.push_back(tag);
              quarantine_until.push_back(cycle + QUARANTINE_CYCLES);
            end else if (tag < NUM_TAGS) free_tags.push_back(tag);
            else free_itags.push_back(tag);
          end
        end
        if (rdctx.free_valid[k]) begin
          automatic int b = int'(rdctx.free_block[k]);
          if (!blk_owned[b]) fail($sformatf("block %0d freed twice", b));
          blk_owned[b] = 0;
          free_rows[b%BANKS].push_back(b / BANKS);
        end
      end
      while (quarantine_tag.size() > 0 && quarantine_until[0] <= cycle) begin
        automatic int tag = quarantine_tag.pop_front();
        void'(quarantine_until.pop_front());
        if (tag < NUM_TAGS) free_tags.push_back(tag);
        else free_itags.push_back(tag);
      end
      if (rdctx.slot_free_valid) begin
        automatic int s = int'(rdctx.slot_free);
        if (!s_open[s]) fail($sformatf("slot %0d freed twice", s));
        s_open[s] = 0;
        free_slots.push_back(s);
      end
    end
  end

  // ==========================================================================
  // Error events and internal answers
  // ==========================================================================

  function automatic logic [HDR_W-1:0] timeout_hdr(int f, int tag);
    logic [31:0] dw0;
    logic [31:0] dw1;
    dw0 = {FMT_4DW_NODATA, TYPE_MEM, 1'(tag >> 9), 3'b000, 1'(tag >> 8), 19'd0};
    dw1 = {rid_of(f), 8'(tag), 8'h00};
    return {64'd0, dw1, dw0};
  endfunction

  task automatic check_event(int lane, ebl_err_code_e code, logic [FUNC_W-1:0] f,
                             logic [HDR_W-1:0] hdr);
    events_seen++;
    if (code == ERR_CPL_TIMEOUT) begin
      if (expect_timeout_func.size() == 0) begin
        fail($sformatf("lane %0d: unexpected timeout event", lane));
        return;
      end
      if (int'(f) != expect_timeout_func[0] || hdr != timeout_hdr(expect_timeout_func[0], expect_timeout_tag[0])) begin
        fail($sformatf(
             "lane %0d: timeout event func %0d hdr %h, expected tag %0d func %0d",
             lane,
             f,
             hdr,
             expect_timeout_tag[0],
             expect_timeout_func[0]
             ));
      end
      void'(expect_timeout_func.pop_front());
      void'(expect_timeout_tag.pop_front());
      return;
    end
    if (expect_code[lane].size() == 0) begin
      fail($sformatf("lane %0d: unexpected event %s", lane, code.name()));
      return;
    end
    if (int'(code) != expect_code[lane][0] || int'(f) != expect_func[lane][0] ||
        hdr != expect_hdr[lane][0]) begin
      fail($sformatf(
           "lane %0d: event %s func %0d, expected %0d func %0d",
           lane,
           code.name(),
           f,
           expect_code[lane][0],
           expect_func[lane][0]
           ));
    end
    void'(expect_code[lane].pop_front());
    void'(expect_func[lane].pop_front());
    void'(expect_hdr[lane].pop_front());
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (err0.valid) check_event(0, err0.code, err0.func, err0.hdr);
      if (err1.valid) check_event(1, err1.code, err1.func, err1.hdr);
      if (err_tmo.valid) check_event(2, err_tmo.code, err_tmo.func, err_tmo.hdr);
    end
  end

  task automatic check_icpl(int dest, logic [TAG_W-1:0] tag_bits, ebl_icpl_status_e st,
                            logic [SEG_W-1:0] data);
    int tag = int'(tag_bits);
    icpl_seen++;
    if (tag < NUM_TAGS || tag >= CTX_DEPTH || !t_internal[tag]) begin
      fail($sformatf("internal answer for tag %0d that is not an internal read", tag));
      return;
    end
    if (t_dest[tag] != dest) fail($sformatf("tag %0d answered to the wrong unit", tag));
    if (t_icpl_expect[tag]) fail($sformatf("tag %0d answered twice", tag));
    if (t_drop[tag]) fail($sformatf("dropped tag %0d answered", tag));
    t_icpl_expect[tag] = 1;
    if (t_state[tag] == T_ACTIVE || int'(st) != t_icpl_status[tag]) begin
      fail($sformatf("tag %0d answered %s, expected %0d", tag, st.name(), t_icpl_status[tag]));
    end
    if (st == ICPL_OK) begin
      for (int i = 0; i < 64; i++) begin
        if (data[8*i+:8] !== mem_byte(t_start[tag] + i, t_nonce[tag])) begin
          fail($sformatf("tag %0d line byte %0d wrong", tag, i));
          break;
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (icpl_walk.valid) check_icpl(ITAG_WALK, icpl_walk.tag, icpl_walk.status, icpl_walk.data);
      if (icpl_inval.valid) begin
        check_icpl(ITAG_INVAL, icpl_inval.tag, icpl_inval.status, icpl_inval.data);
      end
    end
  end

  // ==========================================================================
  // Bank write queue occupancy
  // ==========================================================================

  int write_queue_peak = 0;
  int write_queue_full_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < 8; b++) begin
        for (int l = 0; l < SEGS; l++) begin
          if (int'(u_dut.u_bank.q_count[b][l]) > write_queue_peak)
            write_queue_peak = int'(u_dut.u_bank.q_count[b][l]);
        end
      end
      if (|u_dut.wq_full) write_queue_full_cycles++;
    end
  end
