// ============================================================================
// ebl_reg_table.svh : register table entries of the register tests
// ============================================================================

  localparam int MSIX_CTRL = 12;

  typedef enum int {
    ACC_RW,
    ACC_RO,
    ACC_W1C
  } access_e;

  // writable or clearable bits, reset value, range of values
  typedef struct {
    string     name;
    int        offset;
    access_e   access;
    bit [31:0] mask;
    bit [31:0] reset;
    int        low;
    int        high;
    bit        clamped;
  } reg_t;

  function automatic reg_t make_reg(string name, int offset, access_e access, bit [31:0] mask,
                                    bit [31:0] reset, int low = 0, int high = -1,
                                    bit clamped = 0);
    reg_t r;
    r.name    = name;
    r.offset  = offset;
    r.access  = access;
    r.mask    = mask;
    r.reset   = reset;
    r.low     = low;
    r.high    = high;
    r.clamped = clamped;
    return r;
  endfunction

  // bits written by the byte enables of one DW
  function automatic bit [31:0] byte_mask(bit [3:0] be);
    bit [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8 * b +: 8] = be[b] ? 8'hFF : 8'h00;
    return mask;
  endfunction

  // MSI-X table and pending bits of one function
  function automatic void push_msix_regs(ref reg_t list[$]);
    for (int v = 0; v < VECTORS; v++) begin
      int at;
      at = int'(REG_MSIX_TABLE) + 16 * v;
      list.push_back(make_reg($sformatf("MSIX%0d_ADDR_LO", v), at, ACC_RW, 32'hFFFF_FFFC, 0));
      list.push_back(make_reg($sformatf("MSIX%0d_ADDR_HI", v), at + 4, ACC_RW, 32'hFFFF_FFFF, 0));
      list.push_back(make_reg($sformatf("MSIX%0d_DATA", v), at + 8, ACC_RW, 32'hFFFF_FFFF, 0));
      list.push_back(make_reg($sformatf("MSIX%0d_CTRL", v), at + MSIX_CTRL, ACC_RW, 32'h1, 1));
    end
    list.push_back(make_reg("MSIX_PBA_LO", REG_MSIX_PBA, ACC_RO, 32'h0, 0));
    list.push_back(make_reg("MSIX_PBA_HI", int'(REG_MSIX_PBA) + 4, ACC_RO, 32'h0, 0));
  endfunction
