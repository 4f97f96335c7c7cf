// ============================================================================
// ebl_ctl_bfm.sv : PCIe controller model at the application interface
// ============================================================================

module ebl_ctl_bfm
  import ebl_pkg::*;
  import ebl_ref_pkg::*;
  import ebl_tb_pkg::*;
#(
  parameter int NF = 33
) (
  input  logic                    clk,
  input  logic                    rst_n,

  output logic                    rx_valid,
  input  logic                    rx_ready,
  output logic [SEGS-1:0]         rx_sop,
  output logic [SEGS-1:0]         rx_eop,
  output logic [SEGS*DWIDX_W-1:0] rx_last_dw,
  output logic [SEGS*HDR_W-1:0]   rx_hdr,
  output logic [SEGS*FUNC_W-1:0]  rx_func,
  output logic [SEGS*BAR_W-1:0]   rx_bar,
  output logic [BEAT_W-1:0]       rx_data,
  input  logic                    rx_np_ready,

  input  logic                    tx_valid,
  output logic                    tx_ready,
  input  logic [SEGS-1:0]         tx_sop,
  input  logic [SEGS-1:0]         tx_eop,
  input  logic [SEGS*DWIDX_W-1:0] tx_last_dw,
  input  logic [SEGS*HDR_W-1:0]   tx_hdr,
  input  logic [BEAT_W-1:0]       tx_data,

  output logic [FC_HDR_W-1:0]     fc_ph_limit,
  output logic [FC_DATA_W-1:0]    fc_pd_limit,
  output logic [FC_HDR_W-1:0]     fc_nph_limit,
  output logic [FC_DATA_W-1:0]    fc_npd_limit,
  output logic [FC_HDR_W-1:0]     fc_cplh_limit,
  output logic [FC_DATA_W-1:0]    fc_cpld_limit,
  output logic                    fc_ph_inf,
  output logic                    fc_pd_inf,
  output logic                    fc_nph_inf,
  output logic                    fc_npd_inf,
  output logic                    fc_cplh_inf,
  output logic                    fc_cpld_inf,

  output logic                    link_up,
  output logic [NF-1:0]           cfg_bme,
  output logic [NF*3-1:0]         cfg_mps,
  output logic [NF*3-1:0]         cfg_mrrs,
  output logic [NF-1:0]           cfg_msix_en,
  output logic [NF-1:0]           cfg_msix_mask,
  output logic [NF*RID_W-1:0]     cfg_rid,
  output logic [NF-1:0]           flr_req,
  input  logic [NF-1:0]           flr_done,

  input  logic                    err_valid,
  output logic                    err_ready,
  input  logic [FUNC_W-1:0]       err_func,
  input  logic [4:0]              err_code,
  input  logic [HDR_W-1:0]        err_hdr
);

  // ==========================================================================
  // Function state
  // ==========================================================================

  bit       link = 1'b1;
  bit       bme[NF];
  bit [2:0] mps_code[NF];
  bit [2:0] mrrs_code[NF];
  bit       msix_enable[NF];
  bit       msix_fmask[NF];
  bit       flr_pulse[NF];
  longint   bme_off_cycle[NF];

  initial begin
    for (int f = 0; f < NF; f++) begin
      bme[f]         = 1'b1;
      mps_code[f]    = 3'd1;
      mrrs_code[f]   = 3'd2;
      msix_enable[f] = 1'b1;
      msix_fmask[f]  = 1'b0;
    end
  end

  always_comb begin
    link_up = link;
    for (int f = 0; f < NF; f++) begin
      cfg_bme[f]                 = bme[f];
      cfg_mps[3 * f +: 3]        = mps_code[f];
      cfg_mrrs[3 * f +: 3]       = mrrs_code[f];
      cfg_msix_en[f]             = msix_enable[f];
      cfg_msix_mask[f]           = msix_fmask[f];
      cfg_rid[RID_W * f +: RID_W] = func_rid(f);
      flr_req[f]                 = flr_pulse[f];
    end
  end

  // mirror into the model
  always @(posedge clk) begin
    num_funcs = NF;
    num_vfs   = NF - 1;
    link_down = !link;
    for (int f = 0; f < NF; f++) begin
      // a link-down reset leaves the function's registers at reset
      if (link_reset_open[f] && flr_done[f]) begin
        link_reset_open[f] = 0;
        link_reset_done[f] = cycle;
        reset_registers(f);
      end
      if (func_bme[f] && !bme[f]) bme_off_cycle[f] = cycle;
      func_bme[f]  = bme[f];
      func_mps[f]  = int'(size_code_bytes(mps_code[f]));
      func_mrrs[f] = int'(size_code_bytes(mrrs_code[f]));
    end
  end

  function automatic void set_bme(int func, bit value);
    bme[func] = value;
  endfunction

  function automatic void set_sizes(int func, int mps_bytes, int mrrs_bytes);
    mps_code[func]  = 3'($clog2(mps_bytes / 128));
    mrrs_code[func] = 3'($clog2(mrrs_bytes / 128));
  endfunction

  function automatic void set_all_sizes(int mps_bytes, int mrrs_bytes);
    for (int f = 0; f < NF; f++) set_sizes(f, mps_bytes, mrrs_bytes);
  endfunction

  function automatic void set_msix(int func, bit enable, bit mask);
    msix_enable[func] = enable;
    msix_fmask[func]  = mask;
  endfunction

  // Function-level reset, a one-cycle request answered by a flr_done pulse.
  // With allow_live set, the live requests of the function may end SLVERR.
  // They are marked at the edge the request rises, because a test that marks
  // them before the call can miss a request accepted at that same clock edge.
  task automatic flr(int func, output longint took, input longint limit = 200000,
                     input bit allow_live = 0);
    longint start;
    @(negedge clk);
    flr_pulse[func] = 1'b1;
    func_resetting[func] = 1'b1;
    if (allow_live) allow_errors(func);
    @(negedge clk);
    flr_pulse[func] = 1'b0;
    start = cycle;
    while (!flr_done[func]) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("FLR of function %0d: no flr_done within %0d cycles", func, limit));
        func_resetting[func] = 1'b0;
        took = -1;
        return;
      end
    end
    func_resetting[func] = 1'b0;
    took = cycle - start;
  endtask

  // The model takes the new state here, not at the next edge, so that a
  // request accepted at the edge where the block samples the change is judged
  // the same way in either order of this model and the DMA masters.
  task automatic set_link(bit value);
    @(negedge clk);
    if (link && !value) link_fell();
    link      = value;
    link_down = !value;
  endtask

  // link down resets every function, each ending with its flr_done pulse
  task automatic wait_link_resets(output longint took, input longint limit = 200000);
    logic [NF-1:0] ended;
    longint        start;
    ended = '0;
    start = cycle;
    while (ended != '1) begin
      @(posedge clk);
      ended |= flr_done;
      if (cycle - start > limit) begin
        fail($sformatf("link down: functions %h without flr_done within %0d cycles", ~ended,
                       limit));
        took = -1;
        return;
      end
    end
    took = cycle - start;
  endtask

  // ==========================================================================
  // Credit limits
  // ==========================================================================

  int  hdr_advert[FC_CLASSES]  = '{32, 32, 32};
  int  data_advert[FC_CLASSES] = '{512, 64, 512};
  bit  hdr_inf[FC_CLASSES]     = '{0, 0, 1};
  bit  data_inf[FC_CLASSES]    = '{0, 0, 1};
  int  hdr_limit[FC_CLASSES];
  int  data_limit[FC_CLASSES];
  int  hdr_used[FC_CLASSES];
  int  data_used[FC_CLASSES];
  int  max_hdr_out[FC_CLASSES];
  int  max_data_out[FC_CLASSES];

  typedef struct {
    longint due;
    int     fc_class;
    int     headers;
    int     data;
  } credit_return_t;

  credit_return_t returns[$];

  function automatic void reset_credits();
    for (int c = 0; c < FC_CLASSES; c++) begin
      hdr_limit[c]  = hdr_advert[c] % (1 << FC_HDR_W);
      data_limit[c] = data_advert[c] % (1 << FC_DATA_W);
      hdr_used[c]   = 0;
      data_used[c]  = 0;
    end
    returns.delete();
  endfunction

  function automatic void set_credits(int fc_class, int headers, int data, bit infinite);
    hdr_advert[fc_class]  = headers;
    data_advert[fc_class] = data;
    hdr_inf[fc_class]     = infinite;
    data_inf[fc_class]    = infinite;
    reset_credits();
  endfunction

  initial reset_credits();

  assign fc_ph_limit   = FC_HDR_W'(hdr_limit[FC_POSTED]);
  assign fc_pd_limit   = FC_DATA_W'(data_limit[FC_POSTED]);
  assign fc_nph_limit  = FC_HDR_W'(hdr_limit[FC_NONPOSTED]);
  assign fc_npd_limit  = FC_DATA_W'(data_limit[FC_NONPOSTED]);
  assign fc_cplh_limit = FC_HDR_W'(hdr_limit[FC_COMPLETION]);
  assign fc_cpld_limit = FC_DATA_W'(data_limit[FC_COMPLETION]);
  assign fc_ph_inf     = hdr_inf[FC_POSTED];
  assign fc_pd_inf     = data_inf[FC_POSTED];
  assign fc_nph_inf    = hdr_inf[FC_NONPOSTED];
  assign fc_npd_inf    = data_inf[FC_NONPOSTED];
  assign fc_cplh_inf   = hdr_inf[FC_COMPLETION];
  assign fc_cpld_inf   = data_inf[FC_COMPLETION];

  // hold back credit returns of one class, to keep TLPs queued in the block
  bit hold_returns[FC_CLASSES];

  function automatic int fc_class_of(ebl_tlp tlp);
    if (tlp.is_cpl()) return FC_COMPLETION;
    if (tlp.is_posted()) return FC_POSTED;
    return FC_NONPOSTED;
  endfunction

  function automatic void charge(ebl_tlp tlp);
    int fc_class;
    int data;
    credit_return_t item;
    fc_class = fc_class_of(tlp);
    data     = tlp.has_data() ? data_credits(tlp.len_dw()) : 0;
    if (!hdr_inf[fc_class]) begin
      if (!credit_fits(hdr_limit[fc_class], hdr_used[fc_class] + 1, FC_HDR_W))
        fail($sformatf("TLP exceeds the header credit limit of class %0d (limit %0d used %0d): %s",
                       fc_class, hdr_limit[fc_class], hdr_used[fc_class], tlp.sprint()));
      hdr_used[fc_class] = (hdr_used[fc_class] + 1) % (1 << FC_HDR_W);
    end
    if (!data_inf[fc_class] && data != 0) begin
      if (!credit_fits(data_limit[fc_class], data_used[fc_class] + data, FC_DATA_W))
        fail($sformatf("TLP exceeds the data credit limit of class %0d (limit %0d used %0d): %s",
                       fc_class, data_limit[fc_class], data_used[fc_class], tlp.sprint()));
      data_used[fc_class] = (data_used[fc_class] + data) % (1 << FC_DATA_W);
    end
    item.due      = cycle + $urandom_range(credit_delay_max, credit_delay_min);
    item.fc_class = fc_class;
    item.headers  = 1;
    item.data     = data;
    returns.push_back(item);
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !link) begin
      reset_credits();
    end else begin
      for (int i = 0; i < returns.size(); i++) begin
        credit_return_t item;
        item = returns[i];
        if (item.due > cycle || hold_returns[item.fc_class]) continue;
        hdr_limit[item.fc_class]  = (hdr_limit[item.fc_class] + item.headers) % (1 << FC_HDR_W);
        data_limit[item.fc_class] = (data_limit[item.fc_class] + item.data) % (1 << FC_DATA_W);
        returns.delete(i);
        i--;
      end
    end
  end

  // ==========================================================================
  // Receive stream to the block
  // ==========================================================================

  ebl_tlp rx_cur;
  int     rx_cur_dw;
  int     rx_tokens;
  int     arrangement[16];
  longint rx_tlps;
  bit     rx_pause;
  bit     hold_host;

  // segment every TLP starts in, -1 for either
  int     rx_start_seg = -1;

  function automatic int link_cost(ebl_tlp tlp);
    return (tlp.is_4dw() ? 24 : 20) + 4 * (tlp.has_data() ? tlp.payload.size() : 0);
  endfunction

  function automatic ebl_tlp pick_rx(bit np_open);
    bit host_ok;
    bit cpl_ok;
    host_ok = !hold_host && host_requests.size() != 0 &&
              (host_requests[0].is_posted() || host_requests[0].is_cpl() || np_open);
    cpl_ok  = host_completions.size() != 0;
    if (link_rate_milli != 0 && rx_tokens < 0) return null;
    if (host_ok && (!cpl_ok || $urandom_range(99, 0) < rx_host_pct)) return host_requests.pop_front();
    if (cpl_ok) return host_completions.pop_front();
    return null;
  endfunction

  task automatic drive_idle();
    rx_valid   <= 1'b0;
    rx_sop     <= '0;
    rx_eop     <= '0;
    rx_last_dw <= '0;
    rx_hdr     <= '0;
    rx_func    <= '0;
    rx_bar     <= '0;
    rx_data    <= '0;
  endtask

  always @(posedge clk) begin
    logic [SEGS-1:0]         sop;
    logic [SEGS-1:0]         eop;
    logic [SEGS*DWIDX_W-1:0] last_dw;
    logic [SEGS*HDR_W-1:0]   hdr;
    logic [SEGS*FUNC_W-1:0]  func;
    logic [SEGS*BAR_W-1:0]   bar;
    logic [BEAT_W-1:0]       data;
    bit                      active;

    if (link_rate_milli != 0) begin
      rx_tokens += link_rate_milli;
      if (rx_tokens > 4096 * 1000) rx_tokens = 4096 * 1000;
    end

    if (!link) begin
      rx_cur = null;
      drive_idle();
    end else if (!rst_n) begin
      // a TLP cut by the block reset is abandoned by the controller
      if (rx_valid) rx_cur = null;
      drive_idle();
    end else if (!rx_valid || rx_ready) begin
      sop     = '0;
      eop     = '0;
      last_dw = '0;
      hdr     = '0;
      func    = '0;
      bar     = '0;
      data    = '0;
      active  = 0;
      if (rx_cur != null || !rx_pause && $urandom_range(99, 0) >= rx_idle_pct) begin
        for (int s = 0; s < SEGS; s++) begin
          int count;
          if (rx_cur == null) begin
            if (rx_start_seg >= 0 && s != rx_start_seg) continue;
            if (rx_pause || $urandom_range(99, 0) < rx_gap_pct) continue;
            rx_cur = pick_rx(rx_np_ready);
            if (rx_cur == null) continue;
            if (link_rate_milli != 0) rx_tokens -= 1000 * link_cost(rx_cur);
            sop[s]                  = 1'b1;
            hdr[HDR_W * s +: HDR_W] = rx_cur.pack();
            func[FUNC_W * s +: FUNC_W] = FUNC_W'(rx_cur.func);
            bar[BAR_W * s +: BAR_W] = BAR_W'(rx_cur.bar);
            rx_cur_dw               = 0;
            rx_tlps++;
          end
          active = 1;
          count  = rx_cur.payload.size() - rx_cur_dw;
          if (count > SEG_DW) count = SEG_DW;
          for (int i = 0; i < count; i++)
            data[SEG_W * s + 32 * i +: 32] = rx_cur.payload[rx_cur_dw + i];
          rx_cur_dw += count;
          if (rx_cur_dw >= rx_cur.payload.size()) begin
            eop[s] = 1'b1;
            last_dw[DWIDX_W * s +: DWIDX_W] = DWIDX_W'(count == 0 ? 0 : count - 1);
            rx_cur = null;
          end
        end
      end
      if (active) arrangement[{sop[0], eop[0], sop[1], eop[1]}]++;
      rx_valid   <= active;
      rx_sop     <= sop;
      rx_eop     <= eop;
      rx_last_dw <= last_dw;
      rx_hdr     <= hdr;
      rx_func    <= func;
      rx_bar     <= bar;
      rx_data    <= data;
    end
  end

  // ==========================================================================
  // Transmit stream from the block
  // ==========================================================================

  ebl_tlp tx_cur;
  int     tx_tokens;
  longint tx_tlps;
  longint tx_payload_bytes;
  bit     tx_hold;

  function automatic int tx_rate();
    return link_rate_milli != 0 ? link_rate_milli : tx_rate_milli;
  endfunction

  always @(posedge clk) begin
    if (tx_rate() != 0) begin
      tx_tokens += tx_rate();
      if (tx_tokens > 4096 * 1000) tx_tokens = 4096 * 1000;
    end
    tx_ready <= !tx_hold && $urandom_range(99, 0) < tx_ready_pct &&
                (tx_rate() == 0 || tx_tokens >= 0);
  end

  function automatic void finish_tx(ebl_tlp tlp);
    tlp.seq   = tx_seq++;
    tlp.stamp = cycle;
    tx_tlps++;
    if (tlp.has_data()) tx_payload_bytes += 4 * tlp.payload.size();
    if (tx_rate() != 0) tx_tokens -= 1000 * link_cost(tlp);
    charge(tlp);
    if (!tlp.is_cpl()) begin
      int f;
      f = rid_func(tlp.requester);
      if (f >= 0 && f < NF && !bme[f] && cycle - bme_off_cycle[f] > bme_grace)
        fail($sformatf("TLP of function %0d with bus master enable clear: %s", f, tlp.sprint()));
    end
    block_tlps.push_back(tlp);
    if (keep_tx_log) begin
      tx_log.push_back(tlp);
      if (tx_log.size() > 65536) void'(tx_log.pop_front());
    end
  endfunction

  // A beat that starts a TLP is offered only while the link is up. The first
  // such beat of each link-down period fails.
  longint link_down_starts;

  always @(posedge clk) begin
    if (!rst_n || link) begin
      link_down_starts = 0;
    end else if (tx_valid && |tx_sop) begin
      if (link_down_starts == 0)
        fail($sformatf("TLP start offered while link_up is low (sop %b ready %b)", tx_sop,
                       tx_ready));
      link_down_starts++;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (tx_valid) fail("tx_valid high in reset");
      tx_cur = null;
    end else if (tx_valid && tx_ready) begin
      for (int s = 0; s < SEGS; s++) begin
        int count;
        if (tx_sop[s]) begin
          if (tx_cur != null) fail($sformatf("tx segment %0d starts a TLP inside another", s));
          tx_cur = new();
          tx_cur.unpack(tx_hdr[HDR_W * s +: HDR_W]);
          take_header(tx_cur);
          if (!tx_cur.has_data()) begin
            if (!tx_eop[s]) fail("header-only TLP without eop in its segment");
            finish_tx(tx_cur);
            tx_cur = null;
            continue;
          end
        end
        if (tx_cur == null) begin
          if (tx_eop[s]) fail($sformatf("tx segment %0d ends a TLP that never started", s));
          continue;
        end
        count = tx_eop[s] ? int'(tx_last_dw[DWIDX_W * s +: DWIDX_W]) + 1 : SEG_DW;
        for (int i = 0; i < count; i++)
          tx_cur.payload.push_back(tx_data[SEG_W * s + 32 * i +: 32]);
        if (tx_cur.payload.size() > tx_cur.len_dw())
          fail($sformatf("TLP payload longer than its length: %s", tx_cur.sprint()));
        if (tx_eop[s]) begin
          if (tx_cur.payload.size() != tx_cur.len_dw())
            fail($sformatf("TLP payload of %0d DW for length %0d", tx_cur.payload.size(),
                           tx_cur.len_dw()));
          finish_tx(tx_cur);
          tx_cur = null;
        end
      end
    end
  end

  // ==========================================================================
  // Error-event sink
  // ==========================================================================

  longint events;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (err_valid) fail("err_valid high in reset");
    end else if (err_valid && err_ready) begin
      events++;
      take_event(int'(err_func), int'(err_code), err_hdr);
    end
    err_ready <= $urandom_range(99, 0) < err_ready_pct;
  end

endmodule
