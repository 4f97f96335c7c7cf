// ============================================================================
// ebl_tx_arb_tb_pkg.sv : reference model of the transmit arbiter test
// ============================================================================

package ebl_tx_arb_tb_pkg;

  import ebl_pkg::*;

  // ==========================================================================
  // Stimulus records
  // ==========================================================================

  typedef struct {
    int                  source;
    int                  func;
    bit                  write;
    logic [63:0]         addr;
    int                  dws;
    logic [BE_W-1:0]     first_be;
    logic [BE_W-1:0]     last_be;
    logic [TAG_W-1:0]    tag;
    bit                  ns;
    logic [COOKIE_W-1:0] cookie;
  } request_t;

  typedef struct {
    ebl_cpl_hdr_t hdr;
    bit           has_data;
    logic [63:0]  data;
  } completion_t;

  // ==========================================================================
  // Host memory contents
  // ==========================================================================

  function automatic logic [7:0] mem_byte(input logic [63:0] addr);
    logic [63:0] mix;
    mix = addr * 64'h9E37_79B9_7F4A_7C15;
    return mix[63:56] ^ mix[31:24];
  endfunction

  function automatic logic [31:0] mem_dw(input logic [63:0] addr);
    return {mem_byte(addr + 3), mem_byte(addr + 2), mem_byte(addr + 1), mem_byte(addr)};
  endfunction

  // 128-byte lines from the one that holds the address, bytes in place
  function automatic int line_count(input request_t r);
    return (int'(r.addr[6:0]) + 4 * r.dws + 127) / 128;
  endfunction

  function automatic logic [BEAT_W-1:0] line_data(input request_t r, input int index);
    logic [BEAT_W-1:0] line;
    logic [      63:0] base;
    base = {r.addr[63:7], 7'b0} + 64'(128 * index);
    for (int b = 0; b < BEAT_W / 8; b++) begin
      line[8*b+:8] = mem_byte(base + 64'(b));
    end
    return line;
  endfunction

  // ==========================================================================
  // Reference headers
  // ==========================================================================

  function automatic logic [127:0] request_header(input request_t r, input logic [15:0] rid);
    logic        four_dw;
    logic [31:0] dw0;
    logic [31:0] dw1;
    logic [31:0] dw2;
    logic [31:0] dw3;
    four_dw = r.addr[63:32] != '0;
    // fmt, type, T9, TC, T8, attr[2], LN, TH, TD, EP, attr[1:0], AT, length
    dw0 = {
      1'b0,
      r.write,
      four_dw,
      5'b00000,
      r.tag[9],
      3'b000,
      r.tag[8],
      1'b0,
      1'b0,
      1'b0,
      1'b0,
      1'b0,
      1'b0,
      r.ns,
      2'b00,
      10'(r.dws)
    };
    dw1 = {rid, r.tag[7:0], r.last_be, r.first_be};
    if (four_dw) begin
      dw2 = r.addr[63:32];
      dw3 = {r.addr[31:2], 2'b00};
    end else begin
      dw2 = {r.addr[31:2], 2'b00};
      dw3 = '0;
    end
    return {dw3, dw2, dw1, dw0};
  endfunction

  function automatic logic [127:0] completion_header(input completion_t c);
    logic [31:0] dw0;
    logic [31:0] dw1;
    logic [31:0] dw2;
    dw0 = {
      c.has_data ? 3'b010 : 3'b000,
      5'b01010,
      c.hdr.tag[9],
      c.hdr.tc,
      c.hdr.tag[8],
      c.hdr.attr[ATTR_IDO],
      1'b0,
      1'b0,
      1'b0,
      c.hdr.ep,
      c.hdr.attr[ATTR_RO],
      c.hdr.attr[ATTR_NS],
      2'b00,
      c.hdr.length
    };
    dw1 = {c.hdr.completer, c.hdr.status, c.hdr.bcm, c.hdr.byte_count};
    dw2 = {c.hdr.requester, c.hdr.tag[7:0], 1'b0, c.hdr.lower_addr};
    return {32'h0, dw2, dw1, dw0};
  endfunction

  // ==========================================================================
  // Flow control
  // ==========================================================================

  // class of a TLP and the credits it takes: one header, 16 bytes a data credit
  function automatic int header_class(input logic [127:0] hdr);
    if (hdr[28:24] == 5'b01010) begin
      return int'(FC_COMPLETION);
    end
    return hdr[30] ? int'(FC_POSTED) : int'(FC_NONPOSTED);
  endfunction

  function automatic int header_dws(input logic [HDR_W-1:0] hdr);
    return (hdr[LEN_W-1:0] == '0) ? 1 << LEN_W : int'(hdr[LEN_W-1:0]);
  endfunction

  function automatic int data_credits(input logic [127:0] hdr);
    return hdr[30] ? (header_dws(hdr) + 3) / 4 : 0;
  endfunction

  // a TLP fits when (limit - (consumed + cost)) mod 2^w <= 2^(w-1)
  function automatic bit credit_fits(input int limit, input int consumed, input int width);
    int room;
    room = (limit - consumed) & ((1 << width) - 1);
    return room <= (1 << (width - 1));
  endfunction

endpackage
