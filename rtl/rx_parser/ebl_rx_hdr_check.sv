// ============================================================================
// ebl_rx_hdr_check.sv : received TLP header decode and checks
// ============================================================================

module ebl_rx_hdr_check
  import ebl_pkg::*;
(
    input logic           [HDR_W-1:0] hdr,
    input ebl_size_code_t             mps,

    output logic                               is_request,
    output logic                               is_cpl,
    output ebl_hreq_kind_e                     kind,
    output logic                               has_data,
    output logic                               malformed,
    output logic                               poisoned_write,
    output logic                               unexpected_cpl,
    output logic           [PIECE_INDEX_W-1:0] last_piece,
    output logic           [      DWIDX_W-1:0] last_dw
);

  // ==========================================================================
  // Fields
  // ==========================================================================

  localparam logic [TYPE_W-1:0] TYPE_FETCH_ADD = TYPE_W'('b01100);
  localparam logic [TYPE_W-1:0] TYPE_SWAP      = TYPE_W'('b01101);
  localparam logic [TYPE_W-1:0] TYPE_CAS       = TYPE_W'('b01110);
  localparam int DWS_W                         = LEN_W + 1;
  localparam int PAGE_DWS                      = 1024;
  localparam int MPS_MIN_DWS                   = SIZE_MIN_BYTES * 8 / DW_W;
  localparam int MPS_CODES                     = 6;
  localparam ebl_size_code_t MPS_CODE_MAX      = ebl_size_code_t'(MPS_CODES - 1);

  ebl_req_raw_t                    req_view;
  ebl_cpl_raw_t                    cpl_view;
  logic         [       FMT_W-1:0] fmt;
  logic         [      TYPE_W-1:0] pkt_type;
  logic         [        TC_W-1:0] tc;
  logic                            ln;
  logic                            th;
  logic                            td;
  logic                            ep;
  logic         [      ATTR_W-2:0] attr_low;
  logic         [        AT_W-1:0] at;
  logic         [       LEN_W-1:0] length;
  logic         [        BE_W-1:0] last_be;
  logic         [        BE_W-1:0] first_be;
  logic         [        PA_W-1:0] addr;
  logic         [CPL_STATUS_W-1:0] status;
  logic                            cpl_rsvd;
  logic         [       DWS_W-1:0] dws;
  logic         [   MPS_CODES-1:0] over_mps;

  assign req_view = hdr;
  assign cpl_view = hdr;

  assign fmt      = req_view.dw0.fmt;
  assign pkt_type = req_view.dw0.pkt_type;
  assign tc       = req_view.dw0.tc;
  assign ln       = req_view.dw0.ln;
  assign th       = req_view.dw0.th;
  assign td       = req_view.dw0.td;
  assign ep       = req_view.dw0.ep;
  assign attr_low = req_view.dw0.attr_low;
  assign at       = req_view.dw0.at;
  assign length   = req_view.dw0.length;
  assign last_be  = req_view.dw1.last_be;
  assign first_be = req_view.dw1.first_be;
  assign addr     = fmt[0] ? {req_view.dw2, req_view.dw3} : {DW_W'(0), req_view.dw2};
  assign status   = cpl_view.dw1.status;
  assign cpl_rsvd = cpl_view.dw2.rsvd;

  // Fields used further on
  logic unused_fields;
  assign unused_fields = ^{req_view.dw1.requester, req_view.dw1.tag, req_view.dw0.t9,
                           req_view.dw0.t8, req_view.dw0.attr_high, addr[DW_W-1:PAGE_SHIFT],
                           cpl_view};

  assign dws      = (length == '0) ? DWS_W'(PAGE_DWS) : DWS_W'(length);
  assign has_data = fmt[1];

  always_comb begin
    for (int c = 0; c < MPS_CODES; c++) begin
      over_mps[c] = dws > DWS_W'(MPS_MIN_DWS << c);
    end
  end

  // ==========================================================================
  // Format and type
  // ==========================================================================

  logic mem_rd;
  logic mem_wr;
  logic mem_lock;
  logic io;
  logic cfg;
  logic msg;
  logic atomic;
  logic cpl;
  logic cpl_lock;
  logic known;
  logic memory;

  always_comb begin
    mem_rd   = 1'b0;
    mem_wr   = 1'b0;
    mem_lock = 1'b0;
    io       = 1'b0;
    cfg      = 1'b0;
    msg      = 1'b0;
    atomic   = 1'b0;
    cpl      = 1'b0;
    cpl_lock = 1'b0;
    if (!fmt[2]) begin
      if (pkt_type == TYPE_MEM) begin
        mem_rd = !fmt[1];
        mem_wr = fmt[1];
      end
      if (pkt_type == TYPE_MEM_LK) begin
        mem_lock = !fmt[1];
      end
      if (pkt_type == TYPE_IO) begin
        io = !fmt[0];
      end
      if (pkt_type == TYPE_CFG0 || pkt_type == TYPE_CFG1) begin
        cfg = !fmt[0];
      end
      if (pkt_type[TYPE_W-1-:2] == TYPE_MSG[TYPE_W-1-:2]) begin
        msg = fmt[0];
      end
      if (pkt_type == TYPE_FETCH_ADD || pkt_type == TYPE_SWAP || pkt_type == TYPE_CAS) begin
        atomic = fmt[1];
      end
      if (pkt_type == TYPE_CPL) begin
        cpl = !fmt[0];
      end
      if (pkt_type == TYPE_CPL_LK) begin
        cpl_lock = !fmt[0];
      end
    end
  end

  assign memory = mem_rd || mem_wr || mem_lock;
  assign known  = memory || io || cfg || msg || atomic || cpl || cpl_lock;

  // ==========================================================================
  // Field checks
  // ==========================================================================

  logic bad_common;
  logic bad_length;
  logic bad_memory;
  logic bad_byte_enables;
  logic bad_io_cfg;
  logic bad_atomic;
  logic bad_cpl;
  logic contiguous_first;
  logic contiguous_last;
  logic need_contiguous;

  // No digest, no translated or LN traffic, and hints only on memory
  // requests.
  assign bad_common = td || (at != '0) || ln || (th && !(memory || atomic));

  // The length is compared with every MPS and the code only selects the
  // result, because a completion's code comes late from its requester ID.
  assign bad_length = has_data && over_mps[(mps > MPS_CODE_MAX) ? MPS_CODE_MAX : mps];

  // 4 KB crossing, 64-bit form below 4 GB and reserved address bits.
  assign bad_memory = memory && (
      ({1'b0, addr[PAGE_SHIFT-1:2]} + dws > DWS_W'(PAGE_DWS)) ||
      (fmt[0] && addr[PA_W-1:DW_W] == '0) ||
      (!th && addr[1:0] != 2'b00));

  // Holes are allowed only in a single DW or in one aligned QW.
  assign contiguous_first = first_be inside {4'b1111, 4'b1110, 4'b1100, 4'b1000};
  assign contiguous_last  = last_be inside {4'b1111, 4'b0111, 4'b0011, 4'b0001};
  assign need_contiguous  = (dws > DWS_W'(2)) || (dws == DWS_W'(2) && addr[2]);

  always_comb begin
    bad_byte_enables = 1'b0;
    if (memory) begin
      if (dws == DWS_W'(1)) begin
        bad_byte_enables = last_be != 4'b0000;
      end else begin
        bad_byte_enables = (last_be == 4'b0000) || (first_be == 4'b0000) ||
            (need_contiguous && !(contiguous_first && contiguous_last));
      end
    end
  end

  assign bad_io_cfg = (io || cfg) && ((dws != DWS_W'(1)) || (tc != '0) || (attr_low != '0) ||
      (last_be != 4'b0000) || (io && addr[1:0] != 2'b00));

  always_comb begin
    bad_atomic = 1'b0;
    if (atomic) begin
      if (pkt_type == TYPE_CAS) begin
        bad_atomic = !(dws inside {DWS_W'(2), DWS_W'(4), DWS_W'(8)});
      end else begin
        bad_atomic = !(dws inside {DWS_W'(1), DWS_W'(2)});
      end
      if (fmt[0] && addr[PA_W-1:DW_W] == '0) begin
        bad_atomic = 1'b1;
      end
    end
  end

  // Completions come only for TC 0 reads, and carry data only with success.
  assign bad_cpl = (cpl || cpl_lock) && ((tc != '0) || cpl_rsvd ||
      !(status inside {CPL_SC, CPL_UR, CPL_CRS, CPL_CA}) ||
      (has_data != (status == CPL_SC)));

  assign malformed = !known || bad_common || bad_length || bad_memory || bad_byte_enables ||
      bad_io_cfg || bad_atomic || bad_cpl;

  // ==========================================================================
  // Routing
  // ==========================================================================

  // Poisoning applies to TLPs with data, so a poisoned read is served. An
  // unsupported request with data is answered UR, which takes precedence.
  assign poisoned_write = mem_wr && ep;
  assign unexpected_cpl = cpl_lock;
  assign is_cpl         = cpl;
  assign is_request     = known && !cpl && !cpl_lock;

  always_comb begin
    if (mem_rd) begin
      kind = HREQ_MRD;
    end else if (mem_wr) begin
      kind = HREQ_MWR;
    end else if (msg) begin
      kind = HREQ_P_UR;
    end else begin
      kind = HREQ_NP_UR;
    end
  end

  // Piece and DW of payload end
  assign last_piece = has_data ? 6'((dws - DWS_W'(1)) >> 4) : 6'd0;
  assign last_dw    = DWIDX_W'(dws - DWS_W'(1));

endmodule
