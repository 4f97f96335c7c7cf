// ============================================================================
// ebl_cpl_buf_tb.sv : unit testbench of the completion reassembly buffer
// ============================================================================

module ebl_cpl_buf_tb
  import ebl_pkg::*;
#(
    parameter int NUM_TAGS    = 512,
    parameter int RDBUF_BYTES = 131072
);

  localparam int NF = 4;
  localparam int BLK_NUM = RDBUF_BYTES / BLK_BYTES;
  localparam int BLK_ID_W = $clog2(BLK_NUM);
  localparam int BANKS = 8;
  localparam int ROWS = BLK_NUM / BANKS;
  localparam int ITAGS = int_pool(NF);
  localparam int CTX_DEPTH = NUM_TAGS + ITAGS;
  localparam int WATCHDOG = 400000;
  localparam int QUARANTINE_CYCLES = 300;

  // drain and pipeline terms of the specification's drain bound, from the
  // retire of a read's last chunk to its last R beat with R accepted every
  // cycle, the retirement term being the testbench's own retire queue
  localparam int DRAIN_LATENCY = 32;
  localparam int DRAIN_BOUND = BLK_NUM + 3 * RD_SLOTS + DRAIN_LATENCY;

  // completion kinds the link can send
  typedef enum int {
    K_GOOD,
    K_UNEXP_TAG,
    K_WRONG_RID,
    K_BAD_BC,
    K_BAD_LA,
    K_BAD_LEN,
    K_OVERLAP,
    K_POISON,
    K_UR,
    K_CA,
    K_MALFORMED,
    K_LONG
  } kind_e;

  typedef enum int {
    T_FREE,
    T_ACTIVE,
    T_COMPLETE,
    T_RETIRED
  } tstate_e;

  typedef struct {
    int     tag;
    longint start;
    int     bytes_left;
    int     len_dw;
    int     nonce;
    kind_e  kind;
    int     rid_func;
    int     gap;
    int     retire_after;
  } cpl_t;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  ebl_func_if #(.NF(NF)) func ();
  ebl_cpl_lane_if cpl ();
  ebl_rdctx_if #(.BLK_ID_W(BLK_ID_W)) rdctx ();
  ebl_axi_dma_if #(.NF(NF)) axi ();
  ebl_icpl_if icpl_walk ();
  ebl_icpl_if icpl_inval ();
  ebl_err_ev_if err0 ();
  ebl_err_ev_if err1 ();
  ebl_err_ev_if err_tmo ();
  logic [NF-1:0] flr_ack;

  ebl_cpl_buf #(
      .NF         (NF),
      .NUM_TAGS   (NUM_TAGS),
      .RDBUF_BYTES(RDBUF_BYTES),
      .BLK_ID_W   (BLK_ID_W)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .func      (func.unit),
      .flr_ack   (flr_ack),
      .cpl       (cpl.dst),
      .rdctx     (rdctx.buffer),
      .axi_r     (axi.rd_chan),
      .icpl_walk (icpl_walk.src),
      .icpl_inval(icpl_inval.src),
      .err0      (err0.src),
      .err1      (err1.src),
      .err_tmo   (err_tmo.src)
  );

  function automatic logic [RID_W-1:0] rid_of(int f);
    return RID_W'(16'h0300 + f * 9);
  endfunction

  initial begin
    func.link_up   = 1'b1;
    func.bme       = '1;
    func.mps       = '0;
    func.mrrs      = '0;
    func.msix_en   = '0;
    func.msix_mask = '0;
    func.quiesce   = '0;
    for (int f = 0; f < NF; f++) begin
      func.rid[f] = rid_of(f);
    end
  end

  // ==========================================================================
  // Failure reporting
  // ==========================================================================

  int errors = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string reason);
    errors++;
    $display("EBL_TEST_FAIL %s (cycle %0d)", reason, cycle);
    $error("%s", reason);
  endtask

  // host memory, a byte per address and read
  function automatic logic [7:0] mem_byte(longint addr, int nonce);
    return 8'((addr * 37) ^ (addr >> 7) ^ (nonce * 101) ^ 8'h5A);
  endfunction

  // ==========================================================================
  // Reference state, from the contract
  // ==========================================================================

  // slots
  bit                      s_open           [ RD_SLOTS];
  int                      s_id             [ RD_SLOTS];
  int                      s_func           [ RD_SLOTS];
  longint                  s_addr           [ RD_SLOTS];
  int                      s_len            [ RD_SLOTS];
  int                      s_nonce          [ RD_SLOTS];
  bit                      s_armerr         [ RD_SLOTS];
  int                      s_chunks         [ RD_SLOTS];
  int                      s_ctag           [ RD_SLOTS] [32];
  longint                  s_cstart         [ RD_SLOTS] [32];
  int                      s_cbytes         [ RD_SLOTS] [32];
  int                      s_cresp          [ RD_SLOTS] [32];
  int                      id_queue         [      256] [ $];
  int                      free_slots       [        $];

  // tags
  tstate_e                 t_state          [CTX_DEPTH];
  bit                      t_live           [CTX_DEPTH];
  bit                      t_internal       [CTX_DEPTH];
  int                      t_dest           [CTX_DEPTH];
  int                      t_func           [CTX_DEPTH];
  int                      t_slot           [CTX_DEPTH];
  longint                  t_start          [CTX_DEPTH];
  int                      t_bytes          [CTX_DEPTH];
  int                      t_nblk           [CTX_DEPTH];
  int                      t_recv           [CTX_DEPTH];
  bit                      t_term           [CTX_DEPTH];
  bit                      t_drop           [CTX_DEPTH];
  bit                      t_err            [CTX_DEPTH];
  int                      t_nonce          [CTX_DEPTH];
  int                      t_blocks         [CTX_DEPTH] [ 8];
  int                      t_icpl_st        [CTX_DEPTH];
  bit                      t_icpl_exp       [CTX_DEPTH];
  int                      free_tags        [        $];
  int                      free_itags       [        $];
  int                      itag_issued      [        $];
  int                      quar_tag         [        $];
  int                      quar_until       [        $];

  // blocks
  int                      free_rows        [    BANKS] [ $];
  bit                      blk_owned        [  BLK_NUM];

  // completions waiting on the link
  cpl_t                    pool             [        $];
  cpl_t                    late             [        $];
  int                      retire_q         [        $];
  ebl_retire_e             retire_why       [        $];
  bit                      ordered_link = 0;

  // expected error events per lane
  int                      exp_code         [     SEGS] [ $];
  int                      exp_func         [     SEGS] [ $];
  logic        [HDR_W-1:0] exp_hdr          [     SEGS] [ $];

  // expected timeout events, on whichever lane port is free
  int                      exp_tmo_func     [        $];
  int                      exp_tmo_tag      [        $];

  // counters for the summary
  int                      bursts_done = 0;
  int                      beats_seen = 0;
  int                      icpl_seen = 0;
  int                      events_seen = 0;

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
    int     nblk      [32];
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
      nblk[chunks]   = int'(((pos & 63) + (stop - pos) - 1) >> 6) + 1;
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
      if (!take_blocks(nblk[c], fb, got)) begin
        for (int u = 0; u < c; u++) begin
          for (int i = 0; i < nblk[u]; i++) begin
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
      t_nblk[tag]       = nblk[c];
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
        rdctx.ctx_blocks[i] <= (i < nblk[c]) ? BLK_ID_W'(blks[c][i]) : '0;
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
    t_nblk[tag]     = 1;
    t_recv[tag]     = 0;
    t_term[tag]     = 0;
    t_drop[tag]     = 0;
    t_err[tag]      = 0;
    t_nonce[tag]    = $urandom;
    t_icpl_exp[tag] = 0;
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
  int   idle_pct = 10;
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
    if (!cur_busy && (link_hold || pool.size() == 0 || $urandom_range(0, 99) < idle_pct)) begin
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
    exp_code[lane].push_back(int'(code));
    exp_func[lane].push_back(f);
    exp_hdr[lane].push_back(raw_of(header_of(c)));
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
      all = (1 << t_nblk[tag]) - 1;
      unique case (c.kind)
        K_UR: begin
          expect_event(lane, ERR_CPL_UR, t_func[tag], c);
          retire_ref(tag, 1);
          t_icpl_st[tag] = ICPL_UR;
          return;
        end
        K_CA: begin
          expect_event(lane, ERR_CPL_CA, t_func[tag], c);
          retire_ref(tag, 1);
          t_icpl_st[tag] = ICPL_CA;
          return;
        end
        K_BAD_BC, K_BAD_LA, K_BAD_LEN: begin
          expect_event(lane, ERR_CPL_BAD, t_func[tag], c);
          retire_ref(tag, 0);
          t_icpl_st[tag] = ICPL_BAD;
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
        t_icpl_st[tag] = ICPL_BAD;
        return;
      end
      if (c.kind == K_POISON) begin
        expect_event(lane, ERR_CPL_POISONED, t_func[tag], c);
        retire_ref(tag, (t_recv[tag] | blocks_of(c)) == all);
        t_icpl_st[tag] = ICPL_POISON;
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
        t_icpl_st[tag] = ICPL_BAD;
        return;
      end
    end
    all = (1 << t_nblk[tag]) - 1;
    if (last && t_recv[tag] == all) begin
      t_state[tag]   = T_COMPLETE;
      t_term[tag]    = 1;
      t_icpl_st[tag] = ICPL_OK;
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
      t_icpl_st[tag] = (why == RET_TIMEOUT) ? ICPL_TIMEOUT : (why == RET_FLR) ? ICPL_FLUSH : -1;
      if (why == RET_TIMEOUT) begin
        exp_tmo_func.push_back(t_func[tag]);
        exp_tmo_tag.push_back(tag);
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

  int rready_pct = 100;
  int r_slot = -1;
  int r_beat = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      axi.rready <= 1'b0;
    end else begin
      axi.rready <= ($urandom_range(0, 99) < rready_pct);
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
          automatic bit expect_quar;
          if (tag >= CTX_DEPTH || !t_live[tag]) begin
            fail($sformatf("release of tag %0d that is not allocated", tag));
          end else begin
            if (t_state[tag] == T_ACTIVE)
              fail($sformatf("tag %0d released while outstanding", tag));
            expect_quar = (t_state[tag] == T_RETIRED) && !t_term[tag];
            if (rdctx.release_quarantine[k] != expect_quar) begin
              fail($sformatf(
                   "tag %0d released with quarantine %0d, expected %0d",
                   tag,
                   rdctx.release_quarantine[k],
                   expect_quar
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
              quar_tag.push_back(tag);
              quar_until.push_back(cycle + QUARANTINE_CYCLES);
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
      while (quar_tag.size() > 0 && quar_until[0] <= cycle) begin
        automatic int tag = quar_tag.pop_front();
        void'(quar_until.pop_front());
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
      if (exp_tmo_func.size() == 0) begin
        fail($sformatf("lane %0d: unexpected timeout event", lane));
        return;
      end
      if (int'(f) != exp_tmo_func[0] || hdr != timeout_hdr(exp_tmo_func[0], exp_tmo_tag[0])) begin
        fail($sformatf(
             "lane %0d: timeout event func %0d hdr %h, expected tag %0d func %0d",
             lane,
             f,
             hdr,
             exp_tmo_tag[0],
             exp_tmo_func[0]
             ));
      end
      void'(exp_tmo_func.pop_front());
      void'(exp_tmo_tag.pop_front());
      return;
    end
    if (exp_code[lane].size() == 0) begin
      fail($sformatf("lane %0d: unexpected event %s", lane, code.name()));
      return;
    end
    if (int'(code) != exp_code[lane][0] || int'(f) != exp_func[lane][0] ||
        hdr != exp_hdr[lane][0]) begin
      fail($sformatf(
           "lane %0d: event %s func %0d, expected %0d func %0d",
           lane,
           code.name(),
           f,
           exp_code[lane][0],
           exp_func[lane][0]
           ));
    end
    void'(exp_code[lane].pop_front());
    void'(exp_func[lane].pop_front());
    void'(exp_hdr[lane].pop_front());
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
    if (t_icpl_exp[tag]) fail($sformatf("tag %0d answered twice", tag));
    if (t_drop[tag]) fail($sformatf("dropped tag %0d answered", tag));
    t_icpl_exp[tag] = 1;
    if (t_state[tag] == T_ACTIVE || int'(st) != t_icpl_st[tag]) begin
      fail($sformatf("tag %0d answered %s, expected %0d", tag, st.name(), t_icpl_st[tag]));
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

  int wq_peak = 0;
  int wq_full_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < 8; b++) begin
        for (int l = 0; l < SEGS; l++) begin
          if (int'(u_dut.u_bank.q_count[b][l]) > wq_peak)
            wq_peak = int'(u_dut.u_bank.q_count[b][l]);
        end
      end
      if (|u_dut.wq_full) wq_full_cycles++;
    end
  end

  // ==========================================================================
  // Test sequence helpers
  // ==========================================================================

  task automatic wait_quiet(int limit);
    int waited = 0;
    while ((pool.size() != 0 || cur_busy || beat_valid || retire_q.size() != 0 ||
            rdctx.retire_valid) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    // the buffer holds several cycles of work behind the link
    for (int i = 0; i < 200; i++) begin
      bit busy = 0;
      for (int id = 0; id < 256; id++) if (id_queue[id].size() != 0) busy = 1;
      if (!busy) break;
      repeat (20) @(posedge clk);
    end
    repeat (40) @(posedge clk);
  endtask

  task automatic check_drained(string phase);
    for (int id = 0; id < 256; id++) begin
      if (id_queue[id].size() != 0) begin
        fail($sformatf("%s: ID %0d still has %0d reads", phase, id, id_queue[id].size()));
        id_queue[id].delete();
      end
    end
    for (int l = 0; l < SEGS; l++) begin
      if (exp_code[l].size() != 0) begin
        fail($sformatf("%s: lane %0d missed %0d events", phase, l, exp_code[l].size()));
        exp_code[l].delete();
        exp_func[l].delete();
        exp_hdr[l].delete();
      end
    end
    if (exp_tmo_func.size() != 0) begin
      fail($sformatf("%s: %0d timeout events missed", phase, exp_tmo_func.size()));
      exp_tmo_func.delete();
      exp_tmo_tag.delete();
    end
    foreach (itag_issued[i]) begin
      int t = itag_issued[i];
      if (t_icpl_st[t] >= 0 && !t_drop[t] && !t_icpl_exp[t]) begin
        fail($sformatf("%s: internal tag %0d never answered", phase, t));
      end
      if (t_icpl_st[t] < 0 && t_icpl_exp[t]) begin
        fail($sformatf("%s: dropped internal tag %0d answered", phase, t));
      end
      if (t_live[t]) fail($sformatf("%s: internal tag %0d never released", phase, t));
    end
    itag_issued.delete();
    $display("phase %s done at cycle %0d: %0d bursts, %0d beats, %0d events, %0d answers", phase,
             cycle, bursts_done, beats_seen, events_seen, icpl_seen);
  endtask

  // one read whose chunks all complete, with completions added to the pool
  task automatic read_now(int id, int f, longint addr, int len, int mrrs, int max_cpl_blocks,
                          int first_bank = -1);
    int slot;
    cpl_t cs[$];
    do begin
      issue_read(id, f, addr, len, mrrs, max_cpl_blocks, first_bank, slot, cs);
      if (slot < 0) @(posedge clk);
    end while (slot < 0);
    foreach (cs[i]) pool.push_back(cs[i]);
  endtask

  function automatic longint rand_addr(int len);
    longint page = longint'($urandom_range(0, 1 << 20)) << 12;
    int     max_beat = 31 - len;
    longint offset = longint'($urandom_range(0, max_beat)) << 7;
    return page + offset + $urandom_range(0, 127);
  endfunction

  // ==========================================================================
  // Phases
  // ==========================================================================

  // two completions of one tag in one beat and in consecutive beats
  task automatic phase_same_tag();
    int slot;
    cpl_t cs[$];
    ordered_link = 1;
    idle_pct     = 0;
    for (int pattern = 0; pattern < 3; pattern++) begin
      link_hold = 1;
      cs.delete();
      issue_read(pattern, 0, 64'h10000 + pattern * 4096, 3, 512, 1, -1, slot, cs);
      // 0: pairs in one beat, 1: lane 1 then lane 0, 2: lane 0 then lane 0
      foreach (cs[i]) begin
        if (pattern == 1 && i == 0) cs[i].gap = 1;
        if (pattern == 2 && i > 0) cs[i].gap = 1;
        pool.push_back(cs[i]);
      end
      link_hold = 0;
      wait_quiet(2000);
    end
    ordered_link = 0;
    idle_pct     = 10;
    check_drained("same tag");
  endtask

  // every burst length and start, random order split at the RCB
  task automatic phase_random(int reads, int rpct, string name);
    rready_pct = rpct;
    for (int n = 0; n < reads; n++) begin
      int len = $urandom_range(0, 31);
      int mrrs = 128 << $urandom_range(0, 2);
      read_now($urandom_range(0, 255), $urandom_range(0, NF - 1), rand_addr(len), len, mrrs,
               $urandom_range(1, 8));
      if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 20)) @(posedge clk);
    end
    wait_quiet(50000);
    rready_pct = 100;
    check_drained(name);
  endtask

  // in-order R per ID with later reads of an ID completing first
  task automatic phase_id_order();
    int slot;
    cpl_t mine[$];
    cpl_t cs[$];
    link_hold = 1;
    for (int r = 0; r < 12; r++) begin
      cs.delete();
      issue_read(r % 3, 1, rand_addr(3), 3, 256, 2, -1, slot, cs);
      foreach (cs[i]) mine.push_back(cs[i]);
    end
    // newest first on the link
    ordered_link = 1;
    for (int i = mine.size() - 1; i >= 0; i--) pool.push_back(mine[i]);
    link_hold = 0;
    wait_quiet(20000);
    ordered_link = 0;
    check_drained("ID order");
  endtask

  // every bad completion kind, each in a read among good ones
  task automatic phase_bad();
    kind_e kinds[] = '{
        K_UNEXP_TAG,
        K_WRONG_RID,
        K_BAD_BC,
        K_BAD_LA,
        K_BAD_LEN,
        K_OVERLAP,
        K_POISON,
        K_UR,
        K_CA,
        K_MALFORMED
    };
    foreach (kinds[k]) begin
      int slot;
      cpl_t cs[$];
      cpl_t bad;
      link_hold = 1;
      read_now(10, 2, rand_addr(7), 7, 512, 2);
      cs.delete();
      issue_read(11, 3, 64'h2000_0000 + k * 8192, 7, 512, 2, -1, slot, cs);
      read_now(12, 1, rand_addr(7), 7, 512, 2);
      bad = cs[0];
      unique case (kinds[k])
        K_UNEXP_TAG: begin
          bad.kind = K_UNEXP_TAG;
          bad.tag = (free_tags.size() > 0) ? free_tags[0] : CTX_DEPTH + 3;
          bad.rid_func = 1;
          pool.push_back(bad);
          foreach (cs[i]) pool.push_back(cs[i]);
        end
        K_WRONG_RID: begin
          bad.kind     = K_WRONG_RID;
          bad.rid_func = (k % 2 == 0) ? 1 : NF + 1;
          pool.push_back(bad);
          foreach (cs[i]) pool.push_back(cs[i]);
        end
        K_OVERLAP: begin
          // the duplicate follows the original, the rest arrive afterwards
          ordered_link = 1;
          pool.push_back(cs[0]);
          pool.push_back(cs[0]);
          for (int i = 1; i < cs.size(); i++) pool.push_back(cs[i]);
        end
        K_MALFORMED: begin
          // a multi-piece completion whose last piece is marked
          foreach (cs[i]) pool.push_back(cs[i]);
          cs.delete();
          issue_read(13, 3, 64'h3000_0000 + 96, 7, 512, 8, -1, slot, cs);
          cs[0].len_dw     = (512 - 96) / 4;
          cs[0].bytes_left = t_bytes[cs[0].tag];
          cs[0].kind       = K_MALFORMED;
          pool.push_back(cs[0]);
          for (int i = 1; i < cs.size(); i++) if (cs[i].tag != cs[0].tag) pool.push_back(cs[i]);
        end
        default: begin
          bad.kind = kinds[k];
          pool.push_back(bad);
          for (int i = 1; i < cs.size(); i++) pool.push_back(cs[i]);
        end
      endcase
      link_hold = 0;
      wait_quiet(20000);
      ordered_link = 0;
    end
    // faults on the completion that ends the chunk, and a payload past its length
    for (int k = 0; k < 4; k++) begin
      int slot;
      int last_of_first;
      cpl_t cs[$];
      link_hold = 1;
      issue_read(16, 2, 64'h4100_0000 + k * 8192, 7, 512, 2, -1, slot, cs);
      last_of_first = 0;
      foreach (cs[i]) if (cs[i].tag == cs[0].tag) last_of_first = i;
      ordered_link = 1;
      if (k < 3) begin
        cs[last_of_first].kind = (k == 0) ? K_BAD_LA : (k == 1) ? K_BAD_BC : K_BAD_LEN;
        foreach (cs[i]) pool.push_back(cs[i]);
      end else begin
        // the rest of the chunk first, then one block with two pieces too many
        for (int i = 1; i < cs.size(); i++) pool.push_back(cs[i]);
        cs[0].kind = K_LONG;
        pool.push_back(cs[0]);
      end
      link_hold = 0;
      wait_quiet(20000);
      ordered_link = 0;
    end
    // single-completion poisoned and malformed reads
    begin
      int slot;
      cpl_t cs[$];
      link_hold = 1;
      issue_read(14, 0, 64'h4000_0000, 0, 512, 8, -1, slot, cs);
      cs[0].kind = K_POISON;
      pool.push_back(cs[0]);
      cs.delete();
      issue_read(15, 0, 64'h4000_1000, 0, 512, 8, -1, slot, cs);
      cs[0].kind = K_MALFORMED;
      pool.push_back(cs[0]);
      link_hold = 0;
      wait_quiet(20000);
    end
    check_drained("bad completions");
  endtask

  // a completion's write still queued behind others when its read is ready
  task automatic phase_drain_race();
    cpl_t first_half [$];
    cpl_t second_half[$];
    for (int round = 0; round < 4; round++) begin
      // one-block reads, all in bank 3, on their own IDs
      link_hold  = 1;
      rready_pct = 0;
      first_half.delete();
      second_half.delete();
      for (int n = 0; n < 40; n++) begin
        int slot;
        cpl_t cs[$];
        do begin
          issue_read(100 + n, 1, 64'h6000_0000 + round * 65536 + n * 256 + 64, 0, 128, 1, 3, slot,
                     cs);
          if (slot < 0) @(posedge clk);
        end while (slot < 0);
        // some of the later ones time out just after their data arrives
        if (n >= 20 && n % 5 == round % 5) cs[0].retire_after = 1;
        foreach (cs[i]) begin
          if (n < 20) first_half.push_back(cs[i]);
          else second_half.push_back(cs[i]);
        end
      end
      // Odd rounds: the first half waits in the R queue, then the drain
      // streams it while the rest arrives. Even rounds: all arrive at two a
      // beat into an idle drain, so the bank 3 queues back up behind reads
      // that are already complete.
      ordered_link = 1;
      idle_pct     = 0;
      if (round % 2 == 1) begin
        foreach (first_half[i]) pool.push_back(first_half[i]);
        link_hold = 0;
        repeat (150) @(posedge clk);
        link_hold = 1;
        foreach (second_half[i]) pool.push_back(second_half[i]);
      end else begin
        foreach (first_half[i]) pool.push_back(first_half[i]);
        foreach (second_half[i]) pool.push_back(second_half[i]);
      end
      rready_pct = 100;
      link_hold  = 0;
      wait_quiet(50000);
      ordered_link = 0;
      idle_pct     = 10;
    end
    // Bank 3 queues full of writes of reads that cannot drain yet, then
    // one-block reads in bank 3 whose last data lands behind them while the
    // drain is idle.
    for (int round = 0; round < 4; round++) begin
      cpl_t held[$];
      cpl_t now [$];
      link_hold = 1;
      for (int n = 0; n < 24; n++) begin
        int slot;
        cpl_t cs[$];
        if (n % 3 == 2) begin
          issue_read(140 + n, 1, 64'h6800_0000 + round * 65536 + n * 256 + 64, 0, 128, 1, 3, slot,
                     cs);
          if (round % 2 == 1 && n % 6 == 5) cs[0].retire_after = 1;
          foreach (cs[i]) now.push_back(cs[i]);
        end else begin
          issue_read(140 + n, 1, 64'h6900_0000 + round * 65536 + n * 256, 1, 128, 2, 3, slot, cs);
          foreach (cs[i]) begin
            if (cs[i].tag == cs[0].tag) now.push_back(cs[i]);
            else held.push_back(cs[i]);
          end
        end
      end
      ordered_link = 1;
      idle_pct     = 0;
      rready_pct   = 100;
      foreach (now[i]) pool.push_back(now[i]);
      link_hold = 0;
      repeat (300) @(posedge clk);
      foreach (held[i]) pool.push_back(held[i]);
      wait_quiet(50000);
      ordered_link = 0;
      idle_pct     = 10;
    end
    check_drained("drain before write");
  endtask

  // retirement with part of the chunk in, and between pieces of a completion
  task automatic phase_retire();
    int slot;
    cpl_t cs[$];
    // timeout after the first completion of a chunk, the rest arrives late
    link_hold = 1;
    issue_read(30, 2, 64'h7000_0000, 15, 512, 2, -1, slot, cs);
    ordered_link = 1;
    cs[0].retire_after = 1;
    foreach (cs[i]) pool.push_back(cs[i]);
    link_hold = 0;
    wait_quiet(20000);
    // retire while a four-piece completion is on the link
    cs.delete();
    link_hold = 1;
    issue_read(31, 2, 64'h7100_0000, 3, 512, 8, -1, slot, cs);
    cs[0].len_dw     = 128;
    cs[0].bytes_left = 512;
    pool.push_back(cs[0]);
    link_hold = 0;
    wait (cur_busy && cur_piece == 2);
    retire_q.push_back(cs[0].tag);
    retire_why.push_back(RET_TIMEOUT);
    wait_quiet(20000);
    // a complete tag retired while an older read of its ID holds it back
    begin
      cpl_t older[$];
      link_hold = 1;
      issue_read(32, 1, 64'h7200_0000, 1, 128, 2, -1, slot, older);
      cs.delete();
      issue_read(32, 1, 64'h7200_4000, 1, 128, 2, -1, slot, cs);
      foreach (cs[i]) pool.push_back(cs[i]);
      link_hold = 0;
      repeat (100) @(posedge clk);
      retire_q.push_back(cs[0].tag);
      retire_why.push_back(RET_TIMEOUT);
      repeat (20) @(posedge clk);
      foreach (older[i]) pool.push_back(older[i]);
      wait_quiet(20000);
    end
    // both reads of a burst time out, the second has all of its data
    begin
      bit seen[int];
      int dropped;
      link_hold = 1;
      cs.delete();
      issue_read(33, 2, 64'h7300_0000, 7, 512, 8, -1, slot, cs);
      dropped = cs[0].tag;
      foreach (cs[i]) if (cs[i].tag != dropped) pool.push_back(cs[i]);
      link_hold = 0;
      repeat (100) @(posedge clk);
      foreach (cs[i]) begin
        if (!seen.exists(cs[i].tag)) begin
          seen[cs[i].tag] = 1;
          retire_q.push_back(cs[i].tag);
          retire_why.push_back(RET_TIMEOUT);
        end
      end
      wait_quiet(20000);
    end
    ordered_link = 0;
    check_drained("retire");
  endtask

  // ==========================================================================
  // Drain bound
  // ==========================================================================

  function automatic int blocks_free();
    int n = 0;
    for (int b = 0; b < BANKS; b++) n += free_rows[b].size();
    return n;
  endfunction

  // The buffer is filled with complete bursts while R is held, the late
  // burst sits behind ready bursts of its own ID, and its chunks time out.
  // From the last retire, its last beat must leave within the bound.
  task automatic phase_drain_bound(int ahead_same_id);
    localparam int LATE_ID = 210;
    int     slot;
    int     late_slot;
    int     late_tags[$];
    int     last_tag;
    int     fill_id;
    int     fillers;
    int     lasts;
    longint t_retired;
    longint t_done;
    cpl_t   cs[$];
    cpl_t   late[$];

    rready_pct = 0;
    link_hold  = 1;
    for (int k = 0; k < ahead_same_id; k++) begin
      read_now(LATE_ID, 1, 64'hB000_0000 + 64'(k) * 64'h1000, 31, 512, 8, 0);
    end
    do begin
      issue_read(LATE_ID, 2, 64'hB100_0000, 31, 512, 8, 0, late_slot, late);
      if (late_slot < 0) @(posedge clk);
    end while (late_slot < 0);
    foreach (late[i]) begin
      bit seen = 0;
      foreach (late_tags[j]) if (late_tags[j] == late[i].tag) seen = 1;
      if (!seen) late_tags.push_back(late[i].tag);
    end

    // fill every block left with 4 KB bursts, then single blocks
    fill_id = 0;
    fillers = 0;
    forever begin
      if (fill_id == LATE_ID) fill_id++;
      cs.delete();
      issue_read(fill_id % 256, 3, 64'hC000_0000 + 64'(fillers) * 64'h1000, 31, 512, 8, 0, slot, cs);
      if (slot < 0) break;
      foreach (cs[i]) pool.push_back(cs[i]);
      fill_id++;
      fillers++;
    end
    // the blocks of the beats already in the R queue are refilled once
    for (int pass = 0; pass < 2; pass++) begin
      for (int b = 0; b < BANKS; b++) begin
        forever begin
          if (fill_id == LATE_ID) fill_id++;
          cs.delete();
          issue_read(fill_id % 256, 3, 64'hC000_0040 + 64'(fillers) * 64'h1000, 0, 512, 8, b,
                     slot, cs);
          if (slot < 0) break;
          foreach (cs[i]) pool.push_back(cs[i]);
          fill_id++;
          fillers++;
        end
      end
      link_hold = 0;
      while (pool.size() != 0 || cur_busy || beat_valid) @(posedge clk);
      repeat (100) @(posedge clk);
    end
    if (blocks_free() != 0) begin
      fail($sformatf("drain bound: %0d blocks left free", blocks_free()));
    end

    // time out the late burst, then accept R every cycle
    last_tag = late_tags[late_tags.size()-1];
    foreach (late_tags[i]) begin
      retire_q.push_back(late_tags[i]);
      retire_why.push_back(RET_TIMEOUT);
    end
    t_retired = -1;
    while (t_retired < 0) begin
      @(posedge clk);
      if (rdctx.retire_valid && int'(rdctx.retire_tag) == last_tag) t_retired = cycle;
    end
    rready_pct = 100;
    lasts = 0;
    t_done = -1;
    while (t_done < 0 && cycle - t_retired < 4 * DRAIN_BOUND) begin
      @(posedge clk);
      if (axi.rvalid && axi.rready && axi.rlast && int'(axi.rid) == LATE_ID) begin
        lasts++;
        if (lasts == ahead_same_id + 1) t_done = cycle;
      end
    end
    if (t_done < 0) begin
      fail("drain bound: late burst never answered");
    end else if (t_done - t_retired > DRAIN_BOUND) begin
      fail($sformatf("drain bound: last beat %0d cycles after the retire, bound %0d",
                     t_done - t_retired, DRAIN_BOUND));
    end
    $display("drain bound: %0d bursts ahead, last beat %0d cycles after the retire, bound %0d",
             fillers + ahead_same_id, t_done - t_retired, DRAIN_BOUND);
    wait_quiet(20000);
    check_drained("drain bound");
  endtask

  // slots answered whole and internal reads
  task automatic phase_internal();
    int   tag;
    int   tags[$];
    cpl_t cs  [$];
    issue_error_slot(40, 1, 64'h8000_0000, 4);
    read_now(40, 1, rand_addr(2), 2, 256, 2);
    issue_error_slot(40, 1, 64'h8000_1000, 0);
    for (int n = 0; n < 24; n++) begin
      cs.delete();
      issue_internal($urandom_range(0, NF - 1), n % 2, (64'h9000_0000 + n * 64), tag, cs);
      if (tag < 0) continue;
      tags.push_back(tag);
      unique case (n % 6)
        1: cs[0].kind = K_UR;
        2: cs[0].kind = K_CA;
        3: cs[0].kind = K_POISON;
        4: begin
          retire_q.push_back(tag);
          retire_why.push_back((n % 4 == 0) ? RET_CANCEL : RET_TIMEOUT);
          continue;
        end
        5: begin
          // dropped, then completed, timed out or answered badly
          retire_q.push_back(tag);
          retire_why.push_back(RET_STALE);
          repeat (12) @(posedge clk);
          if ((n / 6) % 3 == 2) begin
            cs[0].kind = K_BAD_LA;
          end else if ((n / 6) % 3 == 1) begin
            retire_q.push_back(tag);
            retire_why.push_back(RET_TIMEOUT);
            continue;
          end
        end
        default: begin
        end
      endcase
      pool.push_back(cs[0]);
    end
    wait_quiet(20000);
    check_drained("internal");
  endtask

  // function reset: retire the function's tags, ack once it has nothing left
  task automatic phase_flr();
    int f = 3;
    rready_pct = 50;
    link_hold  = 1;
    for (int n = 0; n < 6; n++) read_now(50 + n, f, rand_addr(5), 5, 256, 2);
    read_now(60, 0, rand_addr(5), 5, 256, 2);
    // deliver only a part of the function's completions
    begin
      cpl_t keep[$];
      foreach (pool[i])
      if (t_func[pool[i].tag] != f || $urandom_range(0, 1) == 0) keep.push_back(pool[i]);
      pool = keep;
    end
    link_hold = 0;
    repeat (100) @(posedge clk);
    func.quiesce[f] <= 1'b1;
    link_hold = 1;
    @(posedge clk);
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (t_live[t] && t_func[t] == f && t_state[t] == T_ACTIVE) begin
        retire_q.push_back(t);
        retire_why.push_back(RET_FLR);
      end
    end
    // completions still queued for the function are late
    begin
      cpl_t keep[$];
      foreach (pool[i]) if (t_func[pool[i].tag] != f) keep.push_back(pool[i]);
      pool = keep;
    end
    link_hold = 0;
    for (int waited = 0; waited < 20000 && !flr_ack[f]; waited++) begin
      @(posedge clk);
    end
    if (!flr_ack[f]) fail("no function reset acknowledge");
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (t_live[t] && t_func[t] == f)
        fail($sformatf("acknowledge with tag %0d of the function", t));
    end
    for (int s = 0; s < RD_SLOTS; s++) begin
      if (s_open[s] && s_func[s] == f) fail($sformatf("acknowledge with slot %0d open", s));
    end
    func.quiesce[f] <= 1'b0;
    rready_pct = 100;
    wait_quiet(20000);
    check_drained("function reset");
  endtask

  // ==========================================================================
  // Main sequence and watchdog
  // ==========================================================================

  initial begin
    rst_n = 1'b0;
    for (int l = 0; l < SEGS; l++) begin
      exp_code[l].delete();
    end
    init_pools();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    phase_same_tag();
    phase_random(60, 100, "random");
    phase_id_order();
    phase_bad();
    phase_drain_race();
    phase_retire();
    phase_internal();
    phase_flr();
    phase_drain_bound(0);
    phase_drain_bound(3);
    phase_random(300, 60, "random with backpressure");

    $display("bank write queues: peak %0d entries, full in %0d cycles", wq_peak, wq_full_cycles);
    if (wq_full_cycles == 0) fail("no bank write queue filled");
    if (errors == 0) begin
      $display("EBL_TEST_PASS %0d bursts, %0d beats, %0d events, %0d internal answers",
               bursts_done, beats_seen, events_seen, icpl_seen);
    end else begin
      $display("EBL_TEST_FAIL %0d mismatches", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("EBL_TEST_FAIL watchdog");
    $error("watchdog");
    $finish;
  end

endmodule

module ebl_cpl_buf_tb_small;
  ebl_cpl_buf_tb #(
      .NUM_TAGS   (128),
      .RDBUF_BYTES(32768)
  ) u_tb ();
endmodule
