// ============================================================================
// ebl_rx_parser.sv : receive parser and checker
// ============================================================================

module ebl_rx_parser
  import ebl_pkg::*;
#(
    parameter int NF = 33
) (
    input logic                clk,
    input logic                rst_n,
          ebl_ctl_rx_if.parser ctl,
          ebl_func_if.unit     func,
          ebl_hreq_if.src      hreq,
          ebl_cpl_lane_if.src  cpl,
          ebl_err_ev_if.src    err0,
          ebl_err_ev_if.src    err1
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  localparam int PIECE_W   = 7;
  localparam int REQ_DEPTH = 8;
  // Entries that can still arrive after the room flag was computed are the
  // beats in the input and check stages and the beat accepted next.
  localparam int IN_FLIGHT = 3 * SEGS;
  // Non-posted requests are held here before rx_np_ready falls.
  localparam int NP_HOLD                 = 4;
  localparam int NP_COUNT_W              = $clog2(2 * REQ_DEPTH + IN_FLIGHT + 1);
  localparam int FIDX_W                  = (NF > 1) ? $clog2(NF) : 1;
  localparam logic [FUNC_W:0] FUNC_LIMIT = (FUNC_W + 1)'(NF);
  localparam int REQ_W                   =
      1 + $bits(ebl_hreq_kind_e) + HDR_W + FUNC_W + BAR_W + MM_DATA_W;
  localparam int REQ_COUNT_W             = $clog2(2 * REQ_DEPTH + 1);

  // Check results of one TLP
  typedef struct packed {
    logic [HDR_W-1:0]         hdr;
    logic [FUNC_W-1:0]        func;
    logic [FUNC_W-1:0]        log_func;
    logic [BAR_W-1:0]         bar;
    logic                     nonposted;
    logic                     request;
    logic                     cpl;
    ebl_hreq_kind_e           kind;
    logic                     has_data;
    logic                     malformed;
    logic                     poisoned;
    logic                     unexpected;
    logic [PIECE_INDEX_W-1:0] last_piece;
    logic [DWIDX_W-1:0]       last_dw;
    logic [MM_DATA_W-1:0]     data;
  } tlp_info_t;

  // input stage
  logic                                          in_valid_q;
  logic           [       SEGS-1:0]              in_sop_q;
  logic           [       SEGS-1:0]              in_eop_q;
  logic           [       SEGS-1:0][DWIDX_W-1:0] in_last_dw_q;
  logic           [       SEGS-1:0][  HDR_W-1:0] in_hdr_q;
  logic           [       SEGS-1:0][ FUNC_W-1:0] in_func_q;
  logic           [       SEGS-1:0][  BAR_W-1:0] in_bar_q;
  logic           [     BEAT_W-1:0]              in_data_q;
  logic           [       SEGS-1:0]              in_np_q;

  // Start segment header checks
  ebl_size_code_t [       SEGS-1:0]              seg_mps;
  logic           [       SEGS-1:0][ FUNC_W-1:0] seg_rid_func;
  tlp_info_t      [       SEGS-1:0]              start_info;

  // TLP open after last beat
  logic                                          open_q;
  tlp_info_t                                     open_info_q;
  logic           [    PIECE_W-1:0]              open_piece_q;

  // Check stage segments
  logic           [       SEGS-1:0]              seg_active;
  tlp_info_t      [       SEGS-1:0]              seg_info;
  logic           [       SEGS-1:0][PIECE_W-1:0] seg_piece;
  logic           [       SEGS-1:0]              seg_short;

  // route stage
  logic                                          out_valid_q;
  logic           [       SEGS-1:0]              out_active_q;
  logic           [       SEGS-1:0]              out_eop_q;
  logic           [       SEGS-1:0][PIECE_W-1:0] out_piece_q;
  logic           [       SEGS-1:0][DWIDX_W-1:0] out_last_dw_q;
  logic           [       SEGS-1:0]              out_short_q;
  tlp_info_t      [       SEGS-1:0]              out_info_q;
  logic           [       SEGS-1:0][  SEG_W-1:0] out_data_q;

  logic           [       SEGS-1:0]              lane_valid;
  logic                                          stall;
  logic                                          advance;
  logic           [       SEGS-1:0]              ends;
  logic           [       SEGS-1:0]              req_push;
  logic           [       SEGS-1:0][  REQ_W-1:0] req_push_data;
  logic           [       SEGS-1:0]              ev_push;
  logic           [       SEGS-1:0][ FUNC_W-1:0] ev_func;
  ebl_err_code_e  [       SEGS-1:0]              ev_code;
  logic           [       SEGS-1:0]              ev_malformed;

  // queue towards the function manager
  logic           [      REQ_W-1:0]              req_head;
  logic                                          req_empty;
  logic           [REQ_COUNT_W-1:0]              req_count;
  int                                            req_next;
  logic                                          room_q;
  logic                                          req_pop;

  // Non-posted request queue
  logic           [       SEGS-1:0]              port_np;
  logic           [       SEGS-1:0]              np_leave;
  logic           [ NP_COUNT_W-1:0]              np_count_q;
  logic           [ NP_COUNT_W-1:0]              np_count_next;
  logic                                          np_room_q;

  // ==========================================================================
  // Input stage
  // ==========================================================================

  assign ctl.ready    = rst_n && room_q && !stall;
  assign ctl.np_ready = rst_n && np_room_q && hreq.np_ready;
  assign advance      = !stall;

  // Everything that is neither a posted request nor a completion is counted
  // as non-posted, malformed types included, because each counted TLP is
  // uncounted exactly once when it leaves.
  function automatic logic nonposted(input logic has_data, input logic [TYPE_W-1:0] pkt_type);
    return !((pkt_type == TYPE_MEM) && has_data) && (pkt_type[TYPE_W-1-:2] != TYPE_MSG[TYPE_W-1-:2])
        && (pkt_type != TYPE_CPL) && (pkt_type != TYPE_CPL_LK);
  endfunction

  ebl_tlp_dw0_t [SEGS-1:0] port_dw0;

  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      port_dw0[s] = ctl.hdr[s][DW_W-1:0];
      port_np[s]  = ctl.sop[s] && nonposted(port_dw0[s].fmt[1], port_dw0[s].pkt_type);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_sop_q   <= '0;
      in_eop_q   <= '0;
    end else if (advance) begin
      in_valid_q <= ctl.valid && ctl.ready;
      in_sop_q   <= ctl.sop;
      in_eop_q   <= ctl.eop;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      in_last_dw_q <= ctl.last_dw;
      in_hdr_q     <= ctl.hdr;
      in_func_q    <= ctl.func;
      in_bar_q     <= ctl.bar;
      in_data_q    <= ctl.data;
      in_np_q      <= port_np;
    end
  end

  // ==========================================================================
  // Header checks
  // ==========================================================================

  localparam int MPS_W = $bits(ebl_size_code_t);

  // Functions whose number has each bit set
  function automatic logic [FUNC_W-1:0][NF-1:0] number_planes();
    logic [FUNC_W-1:0][NF-1:0] planes;
    for (int f = 0; f < NF; f++) begin
      for (int b = 0; b < FUNC_W; b++) begin
        planes[b][f] = f[b];
      end
    end
    return planes;
  endfunction

  localparam logic [FUNC_W-1:0][NF-1:0] FUNC_PLANES = number_planes();

  ebl_cpl_raw_t   [ SEGS-1:0]         in_cpl_view;
  logic           [ SEGS-1:0]         seg_cpl_type;
  ebl_size_code_t [ SEGS-1:0]         seg_rid_mps;
  logic           [ SEGS-1:0][NF-1:0] rid_match;
  logic           [ SEGS-1:0][NF-1:0] rid_first;
  logic           [MPS_W-1:0][NF-1:0] mps_planes;

  assign in_cpl_view = in_hdr_q;

  // MPS codes by bit
  always_comb begin
    for (int f = 0; f < NF; f++) begin
      for (int b = 0; b < MPS_W; b++) begin
        mps_planes[b][f] = func.mps[f][b];
      end
    end
  end

  // A completion has no target function, so its errors are logged against
  // the function whose requester ID it carries, or the PF. The lowest
  // matching function wins and function 0 stands for no match. Each match is
  // masked by an OR of the lower ones and then selects with an AND-OR, to
  // keep a priority chain over every function off this critical path.
  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      for (int f = 0; f < NF; f++) begin
        rid_match[s][f] = in_cpl_view[s].dw2.requester == func.rid[f];
      end

      for (int f = 0; f < NF; f++) begin
        rid_first[s][f] = rid_match[s][f] && !(|(rid_match[s] & ((NF'(1) << f) - NF'(1))));
      end
      rid_first[s][0] = rid_match[s][0] || (rid_match[s] == '0);

      for (int b = 0; b < FUNC_W; b++) begin
        seg_rid_func[s][b] = |(rid_first[s] & FUNC_PLANES[b]);
      end
      for (int b = 0; b < MPS_W; b++) begin
        seg_rid_mps[s][b] = |(rid_first[s] & mps_planes[b]);
      end
    end
  end

  // Completions take the MPS of their requester ID. A function beyond the
  // build is checked against the PF's MPS, and the function manager answers
  // it UR.
  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      seg_cpl_type[s] = !in_cpl_view[s].dw0.fmt[2] && ((in_cpl_view[s].dw0.pkt_type == TYPE_CPL) ||
          (in_cpl_view[s].dw0.pkt_type == TYPE_CPL_LK));
      if (seg_cpl_type[s]) begin
        seg_mps[s] = seg_rid_mps[s];
      end else if ({1'b0, in_func_q[s]} < FUNC_LIMIT) begin
        seg_mps[s] = func.mps[in_func_q[s][FIDX_W-1:0]];
      end else begin
        seg_mps[s] = func.mps[0];
      end
    end
  end

  for (genvar s = 0; s < SEGS; s++) begin : g_check
    ebl_rx_hdr_check u_hdr_chk (
        .hdr           (in_hdr_q[s]),
        .mps           (seg_mps[s]),
        .is_request    (start_info[s].request),
        .is_cpl        (start_info[s].cpl),
        .kind          (start_info[s].kind),
        .has_data      (start_info[s].has_data),
        .malformed     (start_info[s].malformed),
        .poisoned_write(start_info[s].poisoned),
        .unexpected_cpl(start_info[s].unexpected),
        .last_piece    (start_info[s].last_piece),
        .last_dw       (start_info[s].last_dw)
    );

    assign start_info[s].hdr  = in_hdr_q[s];
    assign start_info[s].func = in_func_q[s];
    assign start_info[s].log_func = (start_info[s].cpl || start_info[s].unexpected) ?
        seg_rid_func[s] : in_func_q[s];
    assign start_info[s].bar       = in_bar_q[s];
    assign start_info[s].nonposted = in_np_q[s];
    assign start_info[s].data      = in_data_q[SEG_W*s+:MM_DATA_W];
  end

  // ==========================================================================
  // Straddle split
  // ==========================================================================

  function automatic logic [PIECE_W-1:0] next_piece(input logic [PIECE_W-1:0] piece);
    return (piece == '1) ? piece : piece + PIECE_W'(1);
  endfunction

  // Segment 0 continues the open TLP or starts one. Segment 1 continues the
  // TLP of segment 0 unless that ended, or starts one. A start inside a TLP
  // is a controller fault and the new TLP wins.
  always_comb begin
    seg_active[0] = in_sop_q[0] || open_q;
    seg_info[0]   = in_sop_q[0] ? start_info[0] : open_info_q;
    seg_piece[0]  = in_sop_q[0] ? '0 : next_piece(open_piece_q);

    seg_active[1] = in_sop_q[1] || (seg_active[0] && !in_eop_q[0]);
    seg_info[1]   = in_sop_q[1] ? start_info[1] : seg_info[0];
    seg_piece[1]  = in_sop_q[1] ? '0 : next_piece(seg_piece[0]);

    for (int s = 0; s < SEGS; s++) begin
      if (seg_info[s].has_data) begin
        seg_short[s] = (seg_piece[s] != PIECE_W'(seg_info[s].last_piece)) ||
            (in_last_dw_q[s] != seg_info[s].last_dw);
      end else begin
        seg_short[s] = seg_piece[s] != '0;
      end
    end
  end

  // The controller abandons a TLP that the link going down cuts, so the open
  // TLP is closed while the link is down.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q       <= 1'b0;
      open_piece_q <= '0;
    end else if (advance && in_valid_q) begin
      if (seg_active[1]) begin
        open_q       <= !in_eop_q[1];
        open_piece_q <= seg_piece[1];
      end else if (seg_active[0]) begin
        open_q       <= !in_eop_q[0];
        open_piece_q <= seg_piece[0];
      end
    end else if (!func.link_up) begin
      open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && in_valid_q) begin
      if (seg_active[1]) begin
        open_info_q <= seg_info[1];
      end else if (seg_active[0]) begin
        open_info_q <= seg_info[0];
      end
    end
  end

  // ==========================================================================
  // Route stage
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_active_q <= '0;
      out_eop_q    <= '0;
    end else if (advance) begin
      out_valid_q  <= in_valid_q;
      out_active_q <= in_valid_q ? seg_active : '0;
      out_eop_q    <= in_eop_q & seg_active;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      out_piece_q   <= seg_piece;
      out_last_dw_q <= in_last_dw_q;
      out_short_q   <= seg_short;
      out_info_q    <= seg_info;
      out_data_q    <= in_data_q;
    end
  end

  // ==========================================================================
  // Completions, piece by piece
  // ==========================================================================

  ebl_cpl_raw_t [SEGS-1:0] out_cpl_view;

  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      out_cpl_view[s] = out_info_q[s].hdr;
    end
  end

  // A completion whose header failed is dropped whole, one whose payload
  // did not match is passed on and marked on its last piece.
  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      lane_valid[s] = out_valid_q && out_active_q[s] && out_info_q[s].cpl &&
          !out_info_q[s].malformed;
    end
  end

  assign stall = (|lane_valid) && !cpl.ready;

  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      cpl.valid[s] = lane_valid[s];
      cpl.first[s] = out_piece_q[s] == '0;
      cpl.last[s] = out_eop_q[s];
      cpl.malformed[s] = out_eop_q[s] && out_short_q[s];
      cpl.piece[s] = out_piece_q[s][LANE_PIECE_W-1:0];
      cpl.last_dw[s] = out_last_dw_q[s];
      cpl.raw_hdr[s] = out_info_q[s].hdr;
      cpl.data[s] = out_data_q[s];
      cpl.hdr[s].completer = out_cpl_view[s].dw1.completer;
      cpl.hdr[s].status = out_cpl_view[s].dw1.status;
      cpl.hdr[s].bcm = out_cpl_view[s].dw1.bcm;
      cpl.hdr[s].byte_count = out_cpl_view[s].dw1.byte_count;
      cpl.hdr[s].requester = out_cpl_view[s].dw2.requester;
      cpl.hdr[s].tag = {out_cpl_view[s].dw0.t9, out_cpl_view[s].dw0.t8, out_cpl_view[s].dw2.tag};
      cpl.hdr[s].lower_addr = out_cpl_view[s].dw2.lower_addr;
      cpl.hdr[s].length = out_cpl_view[s].dw0.length;
      cpl.hdr[s].ep = out_cpl_view[s].dw0.ep;
      cpl.hdr[s].tc = out_cpl_view[s].dw0.tc;
      cpl.hdr[s].attr = {out_cpl_view[s].dw0.attr_high, out_cpl_view[s].dw0.attr_low};
    end
  end

  // ==========================================================================
  // Requests and error events, one each per TLP at its end
  // ==========================================================================

  // A vendor-defined type 1 message is dropped here without an event. Every
  // other message goes on as HREQ_P_UR and is logged by the MMIO target.
  localparam int MSG_CODE_W                          = 8;
  localparam logic [MSG_CODE_W-1:0] MSG_VENDOR_TYPE1 = MSG_CODE_W'('h7F);

  logic [SEGS-1:0] vendor_msg;

  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      vendor_msg[s] = (out_info_q[s].kind == HREQ_P_UR) &&
          (out_info_q[s].hdr[DW_W+:MSG_CODE_W] == MSG_VENDOR_TYPE1);
    end
  end

  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      ends[s] = out_valid_q && !stall && out_eop_q[s];
      ev_malformed[s] = out_info_q[s].malformed || out_short_q[s];
      req_push[s] = ends[s] && out_info_q[s].request && !ev_malformed[s] && !out_info_q[s].poisoned
          && !vendor_msg[s];
      ev_push[s]      = ends[s] && (ev_malformed[s] || out_info_q[s].poisoned ||
          out_info_q[s].unexpected);
      req_push_data[s] = {
        out_info_q[s].nonposted,
        out_info_q[s].kind,
        out_info_q[s].hdr,
        out_info_q[s].func,
        out_info_q[s].bar,
        out_info_q[s].data
      };
      ev_func[s] = out_info_q[s].log_func;
      if (ev_malformed[s]) begin
        ev_code[s] = ERR_MALFORMED;
      end else if (out_info_q[s].poisoned) begin
        ev_code[s] = ERR_POISONED_REQ;
      end else begin
        ev_code[s] = ERR_CPL_UNEXPECT;
      end
      np_leave[s] = ends[s] && out_info_q[s].nonposted && !req_push[s];
    end
  end

  ebl_rx_pair_queue #(
      .WIDTH(REQ_W),
      .DEPTH(REQ_DEPTH)
  ) u_req_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (req_push),
      .push_data(req_push_data),
      .pop      (req_pop),
      .pop_data (req_head),
      .empty    (req_empty),
      .count    (req_count)
  );

  assign req_pop  = hreq.valid && hreq.ready;

  // Beats are taken while the request queue can hold every entry already on
  // its way. Non-posted requests are bounded by rx_np_ready, so only posted
  // requests that cannot drain ever lower rx_ready.
  assign req_next = int'(req_count) + int'(req_push[0]) + int'(req_push[1]) - int'(req_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      room_q <= 1'b0;
    end else begin
      room_q <= req_next <= 2 * REQ_DEPTH - IN_FLIGHT;
    end
  end

  // ==========================================================================
  // Non-posted flow control
  // ==========================================================================

  // The controller can still send four non-posted requests after
  // rx_np_ready falls, and two more reach the count in the cycle it is
  // computed, so the parser holds at most NP_HOLD + 5 of them.
  assign np_count_next = np_count_q + NP_COUNT_W'(port_np[0] && ctl.valid && ctl.ready)
                       + NP_COUNT_W'(port_np[1] && ctl.valid && ctl.ready)
                       - NP_COUNT_W'(np_leave[0]) - NP_COUNT_W'(np_leave[1])
                       - NP_COUNT_W'(req_pop && req_head[REQ_W-1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      np_count_q <= '0;
      np_room_q  <= 1'b0;
    end else begin
      np_count_q <= np_count_next;
      np_room_q  <= np_count_next < NP_COUNT_W'(NP_HOLD);
    end
  end

  // ==========================================================================
  // Requests per function
  // ==========================================================================

  // Every TLP other than a completion is counted against its function from
  // the beat that takes it until it is pushed or dropped here, so that a
  // function reset waits for the requests taken before it.
  function automatic logic counted(input logic [TYPE_W-1:0] pkt_type);
    return (pkt_type != TYPE_CPL) && (pkt_type != TYPE_CPL_LK);
  endfunction

  ebl_tlp_dw0_t [SEGS-1:0] out_dw0;

  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      out_dw0[s]        = out_info_q[s].hdr[DW_W-1:0];
      hreq.seen[s]      = ctl.valid && ctl.ready && ctl.sop[s] && counted(port_dw0[s].pkt_type);
      hreq.seen_func[s] = ctl.func[s];
      hreq.gone[s]      = ends[s] && counted(out_dw0[s].pkt_type) && !req_push[s];
      hreq.gone_func[s] = out_info_q[s].func;
    end
  end

  // ==========================================================================
  // Host request port
  // ==========================================================================

  ebl_req_raw_t req_raw;

  assign hreq.valid   = !req_empty;
  assign hreq.kind    = ebl_hreq_kind_e'(req_head[REQ_W-2-:$bits(ebl_hreq_kind_e)]);
  assign req_raw      = req_head[REQ_W-2-$bits(ebl_hreq_kind_e)-:HDR_W];
  assign hreq.func    = req_head[BAR_W+MM_DATA_W+:FUNC_W];
  assign hreq.bar     = req_head[MM_DATA_W+:BAR_W];
  assign hreq.data    = req_head[MM_DATA_W-1:0];
  assign hreq.raw_hdr = req_raw;
  assign hreq.region  = REGION_NONE;
  assign hreq.offset  = '0;

  // The low two address bits carry the processing hint, not the address.
  assign hreq.hdr.fmt       = req_raw.dw0.fmt;
  assign hreq.hdr.pkt_type  = req_raw.dw0.pkt_type;
  assign hreq.hdr.tc        = req_raw.dw0.tc;
  assign hreq.hdr.attr      = {req_raw.dw0.attr_high, req_raw.dw0.attr_low};
  assign hreq.hdr.td        = req_raw.dw0.td;
  assign hreq.hdr.ep        = req_raw.dw0.ep;
  assign hreq.hdr.length    = req_raw.dw0.length;
  assign hreq.hdr.requester = req_raw.dw1.requester;
  assign hreq.hdr.tag       = {req_raw.dw0.t9, req_raw.dw0.t8, req_raw.dw1.tag};
  assign hreq.hdr.last_be   = req_raw.dw1.last_be;
  assign hreq.hdr.first_be  = req_raw.dw1.first_be;
  assign hreq.hdr.addr      = req_raw.dw0.fmt[0] ? {req_raw.dw2, req_raw.dw3[DW_W-1:2], 2'b00} :
      {DW_W'(0), req_raw.dw2[DW_W-1:2], 2'b00};

  // ==========================================================================
  // Error events
  // ==========================================================================

  // One port per segment, so two events a beat reach the logger and the
  // logger decides what is queued or counted as lost. Nothing here waits.
  logic          [SEGS-1:0]             ev_valid_q;
  logic          [SEGS-1:0][FUNC_W-1:0] ev_func_q;
  ebl_err_code_e [SEGS-1:0]             ev_code_q;
  logic          [SEGS-1:0][ HDR_W-1:0] ev_hdr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_valid_q <= '0;
    end else begin
      ev_valid_q <= ev_push;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SEGS; s++) begin
      if (ev_push[s]) begin
        ev_func_q[s] <= ev_func[s];
        ev_code_q[s] <= ev_code[s];
        ev_hdr_q[s]  <= out_info_q[s].hdr;
      end
    end
  end

  assign err0.valid = ev_valid_q[0];
  assign err0.func  = ev_func_q[0];
  assign err0.code  = ev_code_q[0];
  assign err0.hdr   = ev_hdr_q[0];
  assign err1.valid = ev_valid_q[1];
  assign err1.func  = ev_func_q[1];
  assign err1.code  = ev_code_q[1];
  assign err1.hdr   = ev_hdr_q[1];

  logic unused_parser_inputs;
  assign unused_parser_inputs = ^{func.bme, func.mrrs, func.msix_en, func.msix_mask,
                                  func.rid, func.quiesce, req_raw.dw0.ln, req_raw.dw0.th,
                                  req_raw.dw0.at, req_raw.dw3[1:0], port_dw0, out_dw0,
                                  hreq.done, hreq.done_func};

endmodule
