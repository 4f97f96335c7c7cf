// ============================================================================
// ebl_tx_packer.sv : request headers and payload realignment
// ============================================================================

module ebl_tx_packer
  import ebl_pkg::*;
#(
    parameter int NF    = 33,
    parameter int SRC_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic [NF-1:0][RID_W-1:0] rid,

    // grant order
    input logic              order_valid,
    input logic [ SRC_W-1:0] order_source,
    input logic [FUNC_W-1:0] order_func,

    // source requests
    input  logic [TX_SOURCES-1:0]               req_valid,
    output logic [TX_SOURCES-1:0]               req_ready,
    input  logic [TX_SOURCES-1:0]               req_write,
    input  logic [TX_SOURCES-1:0][    PA_W-1:0] req_addr,
    input  logic [TX_SOURCES-1:0][   LEN_W-1:0] req_len,
    input  logic [TX_SOURCES-1:0][    BE_W-1:0] req_first_be,
    input  logic [TX_SOURCES-1:0][    BE_W-1:0] req_last_be,
    input  logic [TX_SOURCES-1:0][   TAG_W-1:0] req_tag,
    input  logic [TX_SOURCES-1:0]               req_ns,
    input  logic [TX_SOURCES-1:0][COOKIE_W-1:0] req_cookie,
    input  logic [TX_SOURCES-1:0]               data_valid,
    output logic [TX_SOURCES-1:0]               data_ready,
    input  logic [TX_SOURCES-1:0][  BEAT_W-1:0] data,

    // head source request
    output logic           accept,
    output logic           accept_write,
    output logic [LEN_W:0] accept_dws,

    // segments to the beat packer
    output logic                chunk_valid,
    input  logic                chunk_ready,
    output logic                chunk_two,
    output logic                chunk_sop,
    output logic [    SEGS-1:0] chunk_eop,
    output logic [ DWIDX_W-1:0] chunk_last_dw,
    output logic [   HDR_W-1:0] chunk_hdr,
    output logic [  BEAT_W-1:0] chunk_data,
    output logic [   SRC_W-1:0] chunk_source,
    output logic [  FUNC_W-1:0] chunk_func,
    output logic [COOKIE_W-1:0] chunk_cookie,
    output logic                chunk_read,
    output logic [   TAG_W-1:0] chunk_tag
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  localparam int LINE_DW  = BEAT_W / 32;
  localparam int OFFSET_W = $clog2(LINE_DW);
  localparam int REM_W    = LEN_W + 1;
  localparam int TAKE_W   = OFFSET_W + 2;

  // request being packed
  logic                busy_q;
  logic [   SRC_W-1:0] source_q;
  logic [  FUNC_W-1:0] func_q;
  logic                write_q;
  logic [    PA_W-1:0] addr_q;
  logic [   LEN_W-1:0] len_q;
  logic [    BE_W-1:0] first_be_q;
  logic [    BE_W-1:0] last_be_q;
  logic [   TAG_W-1:0] tag_q;
  logic                ns_q;
  logic [COOKIE_W-1:0] cookie_q;
  logic                first_q;
  logic [   REM_W-1:0] remain_q;

  // previous payload line
  logic                held_valid_q;
  logic [  BEAT_W-1:0] held_q;

  logic [   SRC_W-1:0] line_source;
  logic                line_valid;
  logic [  BEAT_W-1:0] line;
  logic [OFFSET_W-1:0] offset;
  logic                last_chunk;
  logic [  TAKE_W-1:0] take;
  logic                needs_line;
  logic                chunk_free;
  logic                emit;
  logic                consume;
  logic                done;
  logic                preload;
  logic                head_valid;
  logic                head_write;
  logic [    PA_W-1:0] head_addr;
  logic [   LEN_W-1:0] head_len;
  logic [    BE_W-1:0] head_first_be;
  logic [    BE_W-1:0] head_last_be;
  logic [   TAG_W-1:0] head_tag;
  logic                head_ns;
  logic [COOKIE_W-1:0] head_cookie;
  logic [   REM_W-1:0] head_dws;
  logic                four_dw;
  logic [   RID_W-1:0] requester;
  ebl_req_raw_t        header;
  logic [  BEAT_W-1:0] rotated;

  // ==========================================================================
  // Payload line of the request being packed, or of the next one
  // ==========================================================================

  assign line_source = (busy_q && write_q) ? source_q : order_source;

  // head request and line
  always_comb begin
    head_valid    = 1'b0;
    head_write    = 1'b0;
    head_addr     = '0;
    head_len      = '0;
    head_first_be = '0;
    head_last_be  = '0;
    head_tag      = '0;
    head_ns       = 1'b0;
    head_cookie   = '0;
    line_valid    = 1'b0;
    line          = '0;
    for (int s = 0; s < TX_SOURCES; s++) begin
      if (order_source == SRC_W'(s)) begin
        head_valid    = req_valid[s];
        head_write    = req_write[s];
        head_addr     = req_addr[s];
        head_len      = req_len[s];
        head_first_be = req_first_be[s];
        head_last_be  = req_last_be[s];
        head_tag      = req_tag[s];
        head_ns       = req_ns[s];
        head_cookie   = req_cookie[s];
      end
      if (line_source == SRC_W'(s)) begin
        line_valid = data_valid[s];
        line       = data[s];
      end
    end
  end

  // ==========================================================================
  // Chunk step
  // ==========================================================================

  assign offset     = addr_q[OFFSET_W+1:2];
  assign last_chunk = remain_q <= REM_W'(LINE_DW);
  assign take       = last_chunk ? TAKE_W'(remain_q) : TAKE_W'(LINE_DW);
  assign needs_line = (TAKE_W'(offset) + take) > TAKE_W'(LINE_DW);
  assign chunk_free = !chunk_valid || chunk_ready;

  // The held line is always the first line of the chunk. The next line is
  // needed as well unless the chunk ends inside the held one.
  always_comb begin
    emit    = 1'b0;
    consume = 1'b0;
    if (busy_q && !write_q) begin
      emit = chunk_free;
    end else if (busy_q) begin
      if (!held_valid_q) begin
        consume = line_valid;
      end else if (needs_line) begin
        emit    = chunk_free && line_valid;
        consume = emit;
      end else begin
        emit    = chunk_free;
        consume = emit && !last_chunk && line_valid;
      end
    end
  end

  assign done = emit && (!write_q || last_chunk);

  // ==========================================================================
  // Request from the head of the grant order
  // ==========================================================================

  // The first line of a write is taken with its request when the line port
  // is free, so back-to-back aligned writes leave no gap.
  assign accept = order_valid && head_valid && (!busy_q || done);
  assign preload = accept && head_write && line_valid && (line_source == order_source) && !consume;

  assign head_dws     = (head_len == '0) ? REM_W'(1 << LEN_W) : REM_W'(head_len);
  assign accept_write = head_write;
  assign accept_dws   = head_dws;

  always_comb begin
    req_ready  = '0;
    data_ready = '0;
    for (int s = 0; s < TX_SOURCES; s++) begin
      req_ready[s] = rst_n && order_valid && (!busy_q || done) && order_source == SRC_W'(s);
      data_ready[s] = rst_n && ((consume && source_q == SRC_W'(s))
                                || (preload && order_source == SRC_W'(s)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      held_valid_q <= 1'b0;
      first_q      <= 1'b0;
      remain_q     <= '0;
    end else begin
      if (accept) begin
        busy_q   <= 1'b1;
        first_q  <= 1'b1;
        remain_q <= head_dws;
      end else begin
        if (done) begin
          busy_q <= 1'b0;
        end
        if (emit) begin
          first_q  <= 1'b0;
          remain_q <= remain_q - REM_W'(LINE_DW);
        end
      end

      if (accept) begin
        held_valid_q <= preload;
      end else if (consume) begin
        held_valid_q <= !(emit && last_chunk);
      end else if (emit && write_q) begin
        held_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      source_q   <= order_source;
      func_q     <= order_func;
      write_q    <= head_write;
      addr_q     <= head_addr;
      len_q      <= head_len;
      first_be_q <= head_first_be;
      last_be_q  <= head_last_be;
      tag_q      <= head_tag;
      ns_q       <= head_ns;
      cookie_q   <= head_cookie;
    end
    if (preload || consume) begin
      held_q <= line;
    end
  end

  // ==========================================================================
  // Header
  // ==========================================================================

  // Request header
  assign four_dw = |addr_q[PA_W-1:32];

  always_comb begin
    requester = '0;
    for (int f = 0; f < NF; f++) begin
      if (func_q == FUNC_W'(f)) begin
        requester = rid[f];
      end
    end

    header                       = '0;
    header.dw0.fmt               = {1'b0, write_q, four_dw};
    header.dw0.pkt_type          = TYPE_MEM;
    header.dw0.t9                = tag_q[9];
    header.dw0.t8                = tag_q[8];
    header.dw0.attr_low[ATTR_NS] = ns_q;
    header.dw0.length            = len_q;
    header.dw1.requester         = requester;
    header.dw1.tag               = tag_q[7:0];
    header.dw1.last_be           = last_be_q;
    header.dw1.first_be          = first_be_q;
    if (four_dw) begin
      header.dw2 = addr_q[63:32];
      header.dw3 = {addr_q[31:2], 2'b00};
    end else begin
      header.dw2 = {addr_q[31:2], 2'b00};
    end
  end

  // The address is DW aligned and the first byte enables cover its low bits.
  logic unused_addr_bits;
  assign unused_addr_bits = ^addr_q[1:0];

  // ==========================================================================
  // Payload rotation
  // ==========================================================================

  // DW k of the chunk is DW offset+k of the held line and the next line.
  assign rotated = BEAT_W'({line, held_q} >> (32 * offset));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk_valid <= 1'b0;
    end else if (emit) begin
      chunk_valid <= 1'b1;
    end else if (chunk_ready) begin
      chunk_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      chunk_two     <= write_q && (take > TAKE_W'(SEG_DW));
      chunk_sop     <= first_q;
      chunk_eop[0]  <= !write_q || (last_chunk && take <= TAKE_W'(SEG_DW));
      chunk_eop[1]  <= write_q && last_chunk;
      chunk_last_dw <= write_q ? DWIDX_W'(len_q - LEN_W'(1)) : '0;
      chunk_hdr     <= header;
      chunk_data    <= rotated;
      chunk_source  <= source_q;
      chunk_func    <= func_q;
      chunk_cookie  <= cookie_q;
      chunk_read    <= !write_q;
      chunk_tag     <= tag_q;
    end
  end

endmodule
