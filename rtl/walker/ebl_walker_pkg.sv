// ============================================================================
// ebl_walker_pkg.sv : walk results and table index helpers
// ============================================================================

package ebl_walker_pkg;
  import ebl_pkg::*;

  localparam int TABLE_LINE_W  = PA_W - BLK_SHIFT;
  localparam int ENTRY_W       = 64;
  localparam int ENTRY_INDEX_W = 3;
  localparam int PASID_SIZE_W  = 5;

  // Levels 4 to 1 are the page tables and level 5 is the PASID table. Level 0
  // marks a slot that has no table level yet.
  localparam int                 LEVEL_W     = 3;
  localparam logic [LEVEL_W-1:0] LEVEL_NONE  = 3'd0;
  localparam logic [LEVEL_W-1:0] LEVEL_1     = 3'd1;
  localparam logic [LEVEL_W-1:0] LEVEL_2     = 3'd2;
  localparam logic [LEVEL_W-1:0] LEVEL_3     = 3'd3;
  localparam logic [LEVEL_W-1:0] LEVEL_4     = 3'd4;
  localparam logic [LEVEL_W-1:0] LEVEL_PASID = 3'd5;

  // W_LOOK is the cache lookup of the start step. W_PASID and W_ADDR compute
  // the PASID-table line, and W_ABORT waits for the reader to release the
  // slot before a restart or a free.
  typedef enum logic [3:0] {
    W_FREE,
    W_START,
    W_LOOK,
    W_CTX,
    W_PASID,
    W_ADDR,
    W_READ,
    W_JOIN,
    W_DONE,
    W_ABORT
  } slot_state_e;

  typedef struct packed {
    ebl_fault_e       fault;
    ebl_page_size_e   size;
    logic [PFN_W-1:0] pfn;
    logic             read;
    logic             write;
    logic             ns;
  } result_t;

  // entry check outcome
  typedef struct packed {
    ebl_fault_e     fault;
    ebl_page_size_e size;
  } check_t;

  // Table indexing per level
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [5:0] line_index(input logic [LEVEL_W-1:0] level,
                                            input logic [VPN_W-1:0] vpn);
    case (level)
      LEVEL_4: return vpn[35:30];
      LEVEL_3: return vpn[26:21];
      LEVEL_2: return vpn[17:12];
      default: return vpn[8:3];
    endcase
  endfunction

  function automatic logic [ENTRY_INDEX_W-1:0] entry_index(input logic [LEVEL_W-1:0] level,
                                                           input logic [VPN_W-1:0] vpn);
    case (level)
      LEVEL_4: return vpn[29:27];
      LEVEL_3: return vpn[20:18];
      LEVEL_2: return vpn[11:9];
      default: return vpn[2:0];
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [TABLE_LINE_W-1:0] table_line(input logic [PFN_W-1:0] table_pfn,
                                                         input logic [LEVEL_W-1:0] level,
                                                         input logic [VPN_W-1:0] vpn);
    return TABLE_LINE_W'({table_pfn, line_index(level, vpn)});
  endfunction

  // Region covered by level
  function automatic logic [VPN_W-1:0] region_mask(input logic [LEVEL_W-1:0] level);
    logic [VPN_W-1:0] mask;
    mask = '1;
    case (level)
      LEVEL_1: mask[2:0] = '0;
      LEVEL_2: mask[8:0] = '0;
      LEVEL_3: mask[17:0] = '0;
      default: mask[26:0] = '0;
    endcase
    return mask;
  endfunction

  function automatic result_t leaf_result(input ebl_fault_e fault, input ebl_page_size_e size,
                                          input logic [ENTRY_W-1:0] entry);
    result_t result;
    result.fault = fault;
    result.size  = size;
    result.pfn   = entry[PTE_ADDR_HI:PTE_ADDR_LO];
    result.read  = entry[PTE_R];
    result.write = entry[PTE_W];
    result.ns    = entry[PTE_NS];
    return result;
  endfunction

  function automatic result_t fault_result(input ebl_fault_e fault);
    result_t result;
    result       = '0;
    result.fault = fault;
    return result;
  endfunction

endpackage
