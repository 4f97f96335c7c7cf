// ============================================================================
// ebl_rx_hdr_check.sv : received TLP header decode and checks
// ============================================================================

module ebl_rx_hdr_check
  import ebl_pkg::*;
(
    input logic [HDR_W-1:0] hdr,
    input logic [      2:0] mps,

    output logic                         is_request,
    output logic                         is_cpl,
    output ebl_hreq_kind_e               kind,
    output logic                         has_data,
    output logic                         malformed,
    output logic                         poisoned_write,
    output logic                         unexpected_cpl,
    output logic           [        5:0] last_piece,
    output logic           [DWIDX_W-1:0] last_dw
);

  // ==========================================================================
  // Fields
  // ==========================================================================

  localparam logic [4:0] TYPE_FETCH_ADD = 5'b01100;
  localparam logic [4:0] TYPE_SWAP = 5'b01101;
  localparam logic [4:0] TYPE_CAS = 5'b01110;
  localparam int DWS_W = LEN_W + 1;
  localparam int PAGE_DWS = 1024;

  logic [      2:0] fmt;
  logic [      4:0] pkt_type;
  logic [      2:0] tc;
  logic             ln;
  logic             th;
  logic             td;
  logic             ep;
  logic [      1:0] attr_low;
  logic [      1:0] at;
  logic [LEN_W-1:0] length;
  logic [      3:0] last_be;
  logic [      3:0] first_be;
  logic [     63:0] addr;
  logic [      2:0] status;
  logic             cpl_rsvd;
  logic [DWS_W-1:0] dws;
  logic [DWS_W-1:0] max_dws;

  assign fmt      = hdr[31:29];
  assign pkt_type = hdr[28:24];
  assign tc       = hdr[22:20];
  assign ln       = hdr[17];
  assign th       = hdr[16];
  assign td       = hdr[15];
  assign ep       = hdr[14];
  assign attr_low = hdr[13:12];
  assign at       = hdr[11:10];
  assign length   = hdr[9:0];
  assign last_be  = hdr[39:36];
  assign first_be = hdr[35:32];
  assign addr     = fmt[0] ? {hdr[95:64], hdr[127:96]} : {32'h0, hdr[95:64]};
  assign status   = hdr[47:45];
  assign cpl_rsvd = hdr[71];

  // identity fields, tags and the page offset matter only further on
  logic unused_fields;
  assign unused_fields = ^{hdr[63:48], hdr[44:40], hdr[23], hdr[19:18], addr[31:12]};

  assign dws           = (length == '0) ? DWS_W'(PAGE_DWS) : DWS_W'(length);
  assign max_dws       = DWS_W'(32) << ((mps > 3'd5) ? 3'd5 : mps);
  assign has_data      = fmt[1];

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
      if (pkt_type[4:3] == TYPE_MSG[4:3]) begin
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

  // No digest, no translated or LN traffic, and hints only on memory requests
  assign bad_common = td || (at != 2'b00) || ln || (th && !(memory || atomic));

  assign bad_length = has_data && (dws > max_dws);

  // 4 KB crossing, 64-bit form below 4 GB, reserved address bits
  assign bad_memory = memory && (
      ({1'b0, addr[11:2]} + dws > DWS_W'(PAGE_DWS)) ||
      (fmt[0] && addr[63:32] == '0) ||
      (!th && addr[1:0] != 2'b00));

  // Holes are allowed only in a single DW or in one aligned QW.
  assign contiguous_first = first_be inside {4'b1111, 4'b1110, 4'b1100, 4'b1000};
  assign contiguous_last = last_be inside {4'b1111, 4'b0111, 4'b0011, 4'b0001};
  assign need_contiguous = (dws > DWS_W'(2)) || (dws == DWS_W'(2) && addr[2]);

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

  assign bad_io_cfg = (io || cfg) && ((dws != DWS_W'(1)) || (tc != 3'd0) || (attr_low != 2'b00) ||
      (last_be != 4'b0000) || (io && addr[1:0] != 2'b00));

  always_comb begin
    bad_atomic = 1'b0;
    if (atomic) begin
      if (pkt_type == TYPE_CAS) begin
        bad_atomic = !(dws inside {DWS_W'(2), DWS_W'(4), DWS_W'(8)});
      end else begin
        bad_atomic = !(dws inside {DWS_W'(1), DWS_W'(2)});
      end
      if (fmt[0] && addr[63:32] == '0) begin
        bad_atomic = 1'b1;
      end
    end
  end

  // Completions come only for TC 0 reads, data only with success
  assign bad_cpl = (cpl || cpl_lock) && ((tc != 3'd0) || cpl_rsvd ||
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
  assign is_cpl = cpl;
  assign is_request = known && !cpl && !cpl_lock;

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

  // the piece and DW that must carry the end of the payload
  assign last_piece = has_data ? 6'((dws - DWS_W'(1)) >> 4) : 6'd0;
  assign last_dw    = DWIDX_W'(dws - DWS_W'(1));

endmodule
