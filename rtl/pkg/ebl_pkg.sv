// ============================================================================
// ebl_pkg.sv : shared types, widths and encodings
// ============================================================================

package ebl_pkg;

  // ==========================================================================
  // Build limits
  // ==========================================================================

  localparam int MAX_FUNCS  = 64;
  localparam int FUNC_W     = 6;
  localparam int PASID_W    = 20;
  localparam int VA_W       = 48;
  localparam int PA_W       = 64;
  localparam int PAGE_SHIFT = 12;
  localparam int VPN_W      = VA_W - PAGE_SHIFT;
  localparam int PFN_W      = 40;

  // tags and blocks
  localparam int TAG_W               = 10;
  localparam int INT_TAGS            = 128;
  localparam int INT_TAG_CAP         = 8;
  localparam int INT_TAG_PF_CAP      = 7;
  localparam int BLK_BYTES           = 64;
  localparam int BLK_SHIFT           = 6;
  localparam int CHUNK_MAX_BLKS      = 8;
  localparam int BURST_MAX_BLKS      = 64;
  localparam int BURST_MAX_TAGS      = 32;
  localparam int MAX_READ_BYTES      = 512;
  localparam int CHUNK_BLK_W         = 4;
  localparam int CHUNK_BLK_INDEX_W   = $clog2(CHUNK_MAX_BLKS);
  localparam int CHUNK_BYTES_W       = 10;
  localparam int BURST_CHUNKS_W      = $clog2(BURST_MAX_TAGS + 1);
  localparam int BURST_CHUNK_INDEX_W = $clog2(BURST_MAX_TAGS);
  localparam int BURST_OFFSET_W      = 12;

  // DMA descriptors and order slots
  localparam int DESC_NUM     = 256;
  localparam int DESC_W       = 8;
  localparam int DESC_COUNT_W = $clog2(DESC_NUM + 1);
  localparam int RD_SLOTS     = 256;
  localparam int WR_SLOTS     = 256;
  localparam int SLOT_W       = 8;
  localparam int WLINES       = 256;
  localparam int WLINE_W      = 8;

  // translation
  localparam int MISS_ENTRIES    = 16;
  localparam int MISS_CAP        = 8;
  localparam int WALKS           = 8;
  localparam int WALK_CAP        = 4;
  localparam int UPPER_ENTRIES   = 32;
  localparam int LEAF_LINES      = 32;
  localparam int LEAF_FUNC_CAP   = 16;
  localparam int PREFETCH_AHEAD  = 4;
  localparam int PREFETCH_SLOTS  = 16;
  localparam int NEIGHBOUR_LINES = 4;
  localparam int CTX_ENTRIES     = 128;
  localparam int CTX_ENTRY_W     = 64;
  localparam int XLATE_LANES     = 2;
  localparam int INV_ORDER_W     = 6;

  // deadlines
  localparam int TICK_CNT_W    = 6;
  localparam int TIMEOUT_TICKS = 8;
  localparam int QUAR_TICKS    = 17;

  // Internal tag pool of a build with the given number of functions. INT_TAGS
  // is the largest pool, so tags from NUM_TAGS + INT_TAGS up are never used.
  function automatic int int_pool(input int funcs);
    return (2 * funcs > 64) ? (1 << $clog2(2 * funcs)) : 64;
  endfunction

  // ==========================================================================
  // Link side
  // ==========================================================================

  localparam int DW_W            = 32;
  localparam int SEGS            = 2;
  localparam int SEG_W           = 512;
  localparam int SEG_DW          = SEG_W / DW_W;
  localparam int BEAT_W          = SEGS * SEG_W;
  localparam int HDR_W           = 128;
  localparam int DWIDX_W         = 4;
  localparam int BAR_W           = 3;
  localparam int RID_W           = 16;
  localparam int LEN_W           = 10;
  localparam int BC_W            = 12;
  localparam int LA_W            = 7;
  localparam int BE_W            = 4;
  localparam int FMT_W           = 3;
  localparam int TYPE_W          = 5;
  localparam int TC_W            = 3;
  localparam int ATTR_W          = 3;
  localparam int AT_W            = 2;
  localparam int CPL_STATUS_W    = 3;
  localparam int HDR_TAG_W       = 8;
  localparam int MAX_PAYLOAD_DWS = 1024;
  localparam int PIECE_INDEX_W   = $clog2(MAX_PAYLOAD_DWS / SEG_DW);
  localparam int LANE_PIECE_W    = 4;
  localparam int CPL_PIECES_W    = 7;

  // flow-control counters
  localparam int FC_HDR_W   = 8;
  localparam int FC_DATA_W  = 12;
  localparam int FC_CLASSES = 3;

  typedef enum logic [1:0] {
    FC_POSTED     = 2'd0,
    FC_NONPOSTED  = 2'd1,
    FC_COMPLETION = 2'd2
  } ebl_fc_class_e;

  // DW i of a header is held in bits [DW_W*i +: DW_W] with its byte 0 in
  // the top byte, which keeps the PCIe bit numbering of every field.
  typedef enum logic [FMT_W-1:0] {
    FMT_3DW_NODATA = 3'b000,
    FMT_4DW_NODATA = 3'b001,
    FMT_3DW_DATA   = 3'b010,
    FMT_4DW_DATA   = 3'b011,
    FMT_PREFIX     = 3'b100
  } ebl_tlp_fmt_e;

  localparam logic [TYPE_W-1:0] TYPE_MEM    = TYPE_W'('b00000);
  localparam logic [TYPE_W-1:0] TYPE_MEM_LK = TYPE_W'('b00001);
  localparam logic [TYPE_W-1:0] TYPE_IO     = TYPE_W'('b00010);
  localparam logic [TYPE_W-1:0] TYPE_CFG0   = TYPE_W'('b00100);
  localparam logic [TYPE_W-1:0] TYPE_CFG1   = TYPE_W'('b00101);
  localparam logic [TYPE_W-1:0] TYPE_CPL    = TYPE_W'('b01010);
  localparam logic [TYPE_W-1:0] TYPE_CPL_LK = TYPE_W'('b01011);
  localparam logic [TYPE_W-1:0] TYPE_MSG    = TYPE_W'('b10000);

  typedef enum logic [CPL_STATUS_W-1:0] {
    CPL_SC  = 3'b000,
    CPL_UR  = 3'b001,
    CPL_CRS = 3'b010,
    CPL_CA  = 3'b100
  } ebl_cpl_status_e;

  // Attribute bit positions
  localparam int ATTR_NS  = 0;
  localparam int ATTR_RO  = 1;
  localparam int ATTR_IDO = 2;

  // MPS and MRRS codes
  typedef logic [2:0] ebl_size_code_t;

  localparam int SIZE_BYTES_W   = 13;
  localparam int SIZE_MIN_BYTES = 128;

  function automatic logic [SIZE_BYTES_W-1:0] size_code_bytes(input ebl_size_code_t code);
    return SIZE_BYTES_W'(SIZE_MIN_BYTES) << code;
  endfunction

  // Raw header DWs in link order
  typedef struct packed {
    logic [FMT_W-1:0]  fmt;
    logic [TYPE_W-1:0] pkt_type;
    logic              t9;
    logic [TC_W-1:0]   tc;
    logic              t8;
    logic              attr_high;
    logic              ln;
    logic              th;
    logic              td;
    logic              ep;
    logic [ATTR_W-2:0] attr_low;
    logic [AT_W-1:0]   at;
    logic [LEN_W-1:0]  length;
  } ebl_tlp_dw0_t;

  typedef struct packed {
    logic [RID_W-1:0]     requester;
    logic [HDR_TAG_W-1:0] tag;
    logic [BE_W-1:0]      last_be;
    logic [BE_W-1:0]      first_be;
  } ebl_req_dw1_t;

  typedef struct packed {
    logic [RID_W-1:0]        completer;
    logic [CPL_STATUS_W-1:0] status;
    logic                    bcm;
    logic [BC_W-1:0]         byte_count;
  } ebl_cpl_dw1_t;

  typedef struct packed {
    logic [RID_W-1:0]     requester;
    logic [HDR_TAG_W-1:0] tag;
    logic                 rsvd;
    logic [LA_W-1:0]      lower_addr;
  } ebl_cpl_dw2_t;

  typedef struct packed {
    logic [DW_W-1:0] dw3;
    logic [DW_W-1:0] dw2;
    ebl_req_dw1_t    dw1;
    ebl_tlp_dw0_t    dw0;
  } ebl_req_raw_t;

  typedef struct packed {
    logic [DW_W-1:0] dw3;
    ebl_cpl_dw2_t    dw2;
    ebl_cpl_dw1_t    dw1;
    ebl_tlp_dw0_t    dw0;
  } ebl_cpl_raw_t;

  // decoded request or completion header
  typedef struct packed {
    logic [FMT_W-1:0]  fmt;
    logic [TYPE_W-1:0] pkt_type;
    logic [TC_W-1:0]   tc;
    logic [ATTR_W-1:0] attr;
    logic              td;
    logic              ep;
    logic [LEN_W-1:0]  length;
    logic [RID_W-1:0]  requester;
    logic [TAG_W-1:0]  tag;
    logic [BE_W-1:0]   last_be;
    logic [BE_W-1:0]   first_be;
    logic [PA_W-1:0]   addr;
  } ebl_req_hdr_t;

  typedef struct packed {
    logic [RID_W-1:0]        completer;
    logic [CPL_STATUS_W-1:0] status;
    logic                    bcm;
    logic [BC_W-1:0]         byte_count;
    logic [RID_W-1:0]        requester;
    logic [TAG_W-1:0]        tag;
    logic [LA_W-1:0]         lower_addr;
    logic [LEN_W-1:0]        length;
    logic                    ep;
    logic [TC_W-1:0]         tc;
    logic [ATTR_W-1:0]       attr;
  } ebl_cpl_hdr_t;

  // ==========================================================================
  // GPU side
  // ==========================================================================

  localparam int DMA_DATA_W    = 1024;
  localparam int DMA_STRB_W    = DMA_DATA_W / 8;
  localparam int LINE_OFFSET_W = $clog2(DMA_STRB_W);
  localparam int DMA_ID_W      = 8;
  localparam int DMA_ADDR_W    = VA_W;
  localparam int DMA_USER_W    = FUNC_W + PASID_W;
  localparam int AXI_LEN_W     = 8;
  localparam int AXI_SIZE_W    = 3;
  localparam int AXI_BURST_W   = 2;
  localparam int AXI_RESP_W    = 2;
  localparam int DMA_SIZE      = 7;

  localparam int MM_DATA_W = 64;
  localparam int MM_STRB_W = MM_DATA_W / 8;
  localparam int MM_ADDR_W = 17;
  localparam int MM_ID_W   = FUNC_W + 1;
  localparam int MM_USER_W = FUNC_W;

  localparam int VEC_W     = 4;
  localparam int VECTORS   = 16;
  localparam int DOORBELLS = 16;
  localparam int DB_W      = 4;

  typedef enum logic [1:0] {
    AXI_OKAY   = 2'b00,
    AXI_EXOKAY = 2'b01,
    AXI_SLVERR = 2'b10,
    AXI_DECERR = 2'b11
  } ebl_axi_resp_e;

  typedef enum logic [1:0] {
    BURST_FIXED = 2'b00,
    BURST_INCR  = 2'b01,
    BURST_WRAP  = 2'b10
  } ebl_axi_burst_e;

  // The MMIO master carries the function in AxUSER.
  localparam logic [MM_ADDR_W-1:0] MM_DOORBELL_BASE = MM_ADDR_W'('h1_0000);

  // Window read slots and timeout
  localparam int              WIN_SLOTS         = 8;
  localparam int              WIN_TICK_SHIFT    = 3;
  localparam logic [DW_W-1:0] WIN_TIMEOUT_RESET = DW_W'('h0001_0000);
  localparam logic [DW_W-1:0] WIN_TIMEOUT_MIN   = DW_W'('h0000_0400);

  // Unanswered window writes per function
  localparam int WIN_WR_LIMIT = 16;

  // ==========================================================================
  // Function BAR decode
  // ==========================================================================

  typedef enum logic [2:0] {
    REGION_REG      = 3'd0,
    REGION_MSIX     = 3'd1,
    REGION_WINDOW   = 3'd2,
    REGION_DOORBELL = 3'd3,
    REGION_NONE     = 3'd4
  } ebl_region_e;

  localparam int BAR0_W        = 16;
  localparam int BAR2_W        = 12;
  localparam int REG_ADDR_W    = 13;
  localparam int BAR0_REG_END  = 'h0FFF;
  localparam int BAR0_MSIX_END = 'h1FFF;
  localparam int BAR2_DB_END   = 'h03F;

  // host request kinds after parsing
  typedef enum logic [1:0] {
    HREQ_MRD   = 2'd0,
    HREQ_MWR   = 2'd1,
    HREQ_NP_UR = 2'd2,
    HREQ_P_UR  = 2'd3
  } ebl_hreq_kind_e;

  // Queued host request
  typedef struct packed {
    ebl_hreq_kind_e       kind;
    ebl_region_e          region;
    logic [FUNC_W-1:0]    func;
    logic [BAR0_W-1:0]    offset;
    logic                 two_dw;
    logic                 oversize;
    logic                 poisoned;
    logic [BE_W-1:0]      first_be;
    logic [BE_W-1:0]      last_be;
    logic [HDR_W-1:0]     raw;
    logic [MM_DATA_W-1:0] data;
  } ebl_mmio_entry_t;

  // ==========================================================================
  // Register map, offsets in BAR0 of every function
  // ==========================================================================

  // function identity
  localparam logic [REG_ADDR_W-1:0] REG_FUNC_ID = REG_ADDR_W'('h000);

  // error logger
  localparam logic [REG_ADDR_W-1:0] REG_ERR_STATUS = REG_ADDR_W'('h010);
  localparam logic [REG_ADDR_W-1:0] REG_ERR_FIRST  = REG_ADDR_W'('h014);
  localparam logic [REG_ADDR_W-1:0] REG_ERR_LOST   = REG_ADDR_W'('h018);
  localparam logic [REG_ADDR_W-1:0] REG_ERR_HDR0   = REG_ADDR_W'('h020);
  localparam logic [REG_ADDR_W-1:0] REG_ERR_HDR1   = REG_ADDR_W'('h024);
  localparam logic [REG_ADDR_W-1:0] REG_ERR_HDR2   = REG_ADDR_W'('h028);
  localparam logic [REG_ADDR_W-1:0] REG_ERR_HDR3   = REG_ADDR_W'('h02C);

  // DMA status
  localparam logic [REG_ADDR_W-1:0] REG_DMA_STATUS = REG_ADDR_W'('h040);

  // translation
  localparam logic [REG_ADDR_W-1:0] REG_PASID_BASE_LO = REG_ADDR_W'('h100);
  localparam logic [REG_ADDR_W-1:0] REG_PASID_BASE_HI = REG_ADDR_W'('h104);
  localparam logic [REG_ADDR_W-1:0] REG_PASID_SIZE    = REG_ADDR_W'('h108);

  // command ring
  localparam logic [REG_ADDR_W-1:0] REG_CMD_BASE_LO = REG_ADDR_W'('h200);
  localparam logic [REG_ADDR_W-1:0] REG_CMD_BASE_HI = REG_ADDR_W'('h204);
  localparam logic [REG_ADDR_W-1:0] REG_CMD_SIZE    = REG_ADDR_W'('h208);
  localparam logic [REG_ADDR_W-1:0] REG_CMD_HEAD    = REG_ADDR_W'('h20C);
  localparam logic [REG_ADDR_W-1:0] REG_CMD_TAIL    = REG_ADDR_W'('h210);
  localparam logic [REG_ADDR_W-1:0] REG_CMD_STATUS  = REG_ADDR_W'('h214);
  localparam logic [REG_ADDR_W-1:0] REG_CMD_CTRL    = REG_ADDR_W'('h218);

  // fault ring
  localparam logic [REG_ADDR_W-1:0] REG_FLT_BASE_LO = REG_ADDR_W'('h300);
  localparam logic [REG_ADDR_W-1:0] REG_FLT_BASE_HI = REG_ADDR_W'('h304);
  localparam logic [REG_ADDR_W-1:0] REG_FLT_SIZE    = REG_ADDR_W'('h308);
  localparam logic [REG_ADDR_W-1:0] REG_FLT_HEAD    = REG_ADDR_W'('h30C);
  localparam logic [REG_ADDR_W-1:0] REG_FLT_TAIL    = REG_ADDR_W'('h310);
  localparam logic [REG_ADDR_W-1:0] REG_FLT_STATUS  = REG_ADDR_W'('h314);
  localparam logic [REG_ADDR_W-1:0] REG_FLT_CTRL    = REG_ADDR_W'('h318);
  localparam logic [REG_ADDR_W-1:0] REG_INVAL_LIMIT = REG_ADDR_W'('h400);

  // PF global registers (function 0 only)
  localparam logic [REG_ADDR_W-1:0] REG_CPL_TIMEOUT   = REG_ADDR_W'('h800);
  localparam logic [REG_ADDR_W-1:0] REG_GLOBAL_STATUS = REG_ADDR_W'('h804);
  localparam logic [REG_ADDR_W-1:0] REG_WIN_TIMEOUT   = REG_ADDR_W'('h808);
  localparam logic [REG_ADDR_W-1:0] REG_DRR_WEIGHT    = REG_ADDR_W'('h900);
  localparam logic [REG_ADDR_W-1:0] REG_TAG_QUOTA     = REG_ADDR_W'('hA00);
  localparam logic [REG_ADDR_W-1:0] REG_BLK_QUOTA     = REG_ADDR_W'('hB00);
  localparam logic [REG_ADDR_W-1:0] REG_DESC_QUOTA    = REG_ADDR_W'('hC00);
  localparam logic [REG_ADDR_W-1:0] REG_WLINE_QUOTA   = REG_ADDR_W'('hD00);
  localparam logic [REG_ADDR_W-1:0] REG_PF_GLOBAL_END = REG_ADDR_W'('hDFF);

  // MSI-X table and pending bits
  localparam logic [REG_ADDR_W-1:0] REG_MSIX_TABLE     = REG_ADDR_W'('h1000);
  localparam logic [REG_ADDR_W-1:0] REG_MSIX_TABLE_END = REG_ADDR_W'('h10FF);
  localparam logic [REG_ADDR_W-1:0] REG_MSIX_PBA       = REG_ADDR_W'('h1800);
  localparam logic [REG_ADDR_W-1:0] REG_MSIX_PBA_END   = REG_ADDR_W'('h1807);

  // reset values
  localparam logic [DW_W-1:0]         CPL_TIMEOUT_RESET = DW_W'('h0001_0000);
  localparam logic [DW_W-1:0]         CPL_TIMEOUT_MIN   = DW_W'('h0000_0400);
  localparam int                      DRR_WEIGHT_W      = 16;
  localparam logic [DRR_WEIGHT_W-1:0] DRR_WEIGHT_RESET  = DRR_WEIGHT_W'(512);
  localparam int                      VERSION           = 'h0100;

  // register bus owners
  typedef enum logic [2:0] {
    REG_UNIT_MMIO  = 3'd0,
    REG_UNIT_ERR   = 3'd1,
    REG_UNIT_DMA   = 3'd2,
    REG_UNIT_WALK  = 3'd3,
    REG_UNIT_INVAL = 3'd4,
    REG_UNIT_TX    = 3'd5,
    REG_UNIT_MSIX  = 3'd6,
    REG_UNIT_NONE  = 3'd7
  } ebl_reg_unit_e;

  function automatic ebl_reg_unit_e reg_owner(input logic [REG_ADDR_W-1:0] addr, input logic is_pf);
    ebl_reg_unit_e owner;
    owner = REG_UNIT_NONE;
    if (addr >= REG_MSIX_TABLE) begin
      if (addr <= REG_MSIX_TABLE_END || (addr >= REG_MSIX_PBA && addr <= REG_MSIX_PBA_END)) begin
        owner = REG_UNIT_MSIX;
      end
    end else if (addr < REG_ERR_STATUS) begin
      owner = REG_UNIT_MMIO;
    end else if (addr < REG_DMA_STATUS) begin
      owner = REG_UNIT_ERR;
    end else if (addr < REG_PASID_BASE_LO) begin
      owner = REG_UNIT_DMA;
    end else if (addr < REG_CMD_BASE_LO) begin
      owner = REG_UNIT_WALK;
    end else if (addr < REG_INVAL_LIMIT) begin
      owner = REG_UNIT_INVAL;
    end else if (is_pf && addr == REG_CPL_TIMEOUT) begin
      owner = REG_UNIT_DMA;
    end else if (is_pf && (addr == REG_GLOBAL_STATUS || addr == REG_WIN_TIMEOUT)) begin
      owner = REG_UNIT_MMIO;
    end else if (is_pf && addr >= REG_DRR_WEIGHT && addr < REG_TAG_QUOTA) begin
      owner = REG_UNIT_TX;
    end else if (is_pf && addr >= REG_TAG_QUOTA && addr <= REG_PF_GLOBAL_END) begin
      owner = REG_UNIT_DMA;
    end
    return owner;
  endfunction

  // ==========================================================================
  // Error events
  // ==========================================================================

  localparam int ERR_CODE_W = 5;

  typedef enum logic [ERR_CODE_W-1:0] {
    ERR_NONE           = 5'd0,
    ERR_MALFORMED      = 5'd1,
    ERR_UR_REQUEST     = 5'd2,
    ERR_UNMAPPED_WR    = 5'd3,
    ERR_CA_SENT        = 5'd4,
    ERR_POISONED_REQ   = 5'd5,
    ERR_CPL_UR         = 5'd6,
    ERR_CPL_CA         = 5'd7,
    ERR_CPL_POISONED   = 5'd8,
    ERR_CPL_TIMEOUT    = 5'd9,
    ERR_CPL_UNEXPECT   = 5'd10,
    ERR_CPL_BAD        = 5'd11,
    ERR_CPL_CRS        = 5'd12,
    ERR_WIN_WR_TIMEOUT = 5'd13
  } ebl_err_code_e;

  localparam int ERR_CODES = 14;

  // ==========================================================================
  // Translation tables
  // ==========================================================================

  // Table entry bits
  localparam int PTE_V       = 0;
  localparam int PTE_LEAF    = 1;
  localparam int PTE_R       = 2;
  localparam int PTE_W       = 3;
  localparam int PTE_NS      = 4;
  localparam int PTE_SIZE64K = 5;
  localparam int PTE_ADDR_LO = 12;
  localparam int PTE_ADDR_HI = 51;

  localparam logic [63:0] PTE_RSVD_MASK  = 64'hFFF0_0000_0000_0FC0;
  localparam logic [63:0] PTE_TABLE_RSVD = 64'hFFF0_0000_0000_0FFC;
  localparam logic [63:0] PTE_2M_RSVD    = 64'h0000_0000_001F_F000;
  localparam logic [63:0] PTE_64K_RSVD   = 64'h0000_0000_0000_F000;
  localparam logic [63:0] PASID_RSVD     = 64'hFFF0_0000_0000_0FFE;

  typedef enum logic [1:0] {
    PAGE_4K  = 2'd0,
    PAGE_64K = 2'd1,
    PAGE_2M  = 2'd2
  } ebl_page_size_e;

  // levels: 4 is the root (VA[47:39]), 1 holds 4 KB and 64 KB leaves. The
  // depth is used by the testbench only, so the unused warning is waived.
  /* verilator lint_off UNUSEDPARAM */
  localparam int LEVELS = 4;
  /* verilator lint_on UNUSEDPARAM */

  typedef enum logic [3:0] {
    FLT_NONE        = 4'd0,
    FLT_PASID_RANGE = 4'd1,
    FLT_PASID_INV   = 4'd2,
    FLT_PASID_RSVD  = 4'd3,
    FLT_PTE_INV     = 4'd4,
    FLT_PTE_RSVD    = 4'd5,
    FLT_LEVEL       = 4'd6,
    FLT_PERM_R      = 4'd7,
    FLT_PERM_W      = 4'd8,
    FLT_READ_ERR    = 4'd9,
    FLT_BME         = 4'd10
  } ebl_fault_e;

  // Translation result
  typedef enum logic [1:0] {
    XLATE_HIT   = 2'd0,
    XLATE_FAULT = 2'd1,
    XLATE_RETRY = 2'd2,
    XLATE_PARK  = 2'd3
  } ebl_xlate_status_e;

  // ==========================================================================
  // Command ring and fault ring
  // ==========================================================================

  localparam int CMD_BYTES = 16;
  localparam int FLT_BYTES = 16;

  typedef enum logic [3:0] {
    CMD_INV_PASID = 4'd1,
    CMD_INV_RANGE = 4'd2,
    CMD_INV_FUNC  = 4'd3,
    CMD_WAIT      = 4'd4
  } ebl_cmd_op_e;

  // Command ring entry
  typedef struct packed {
    logic [63:0]        addr;
    logic [31:0]        dw1;
    logic [PASID_W-1:0] pasid;
    logic [VEC_W-1:0]   vector;
    logic [2:0]         rsvd0;
    logic               irq;
    logic [3:0]         opcode;
  } ebl_cmd_t;

  typedef enum logic [1:0] {
    INV_PASID = 2'd0,
    INV_RANGE = 2'd1,
    INV_FUNC  = 2'd2
  } ebl_inv_kind_e;

  // command ring errors in CMD_STATUS
  typedef enum logic [2:0] {
    CMD_ERR_NONE   = 3'd0,
    CMD_ERR_OPCODE = 3'd1,
    CMD_ERR_RSVD   = 3'd2,
    CMD_ERR_READ   = 3'd3,
    CMD_ERR_RANGE  = 3'd4
  } ebl_cmd_err_e;

  // Fault record
  typedef struct packed {
    logic [63:0]        va;
    logic [11:0]        rsvd2;
    logic [PASID_W-1:0] pasid;
    logic [15:0]        rsvd1;
    logic [1:0]         rsvd0;
    logic [FUNC_W-1:0]  func;
    logic [2:0]         rsvd_code;
    logic               write;
    logic [3:0]         code;
  } ebl_fault_rec_t;

  // ==========================================================================
  // Internal sources at the transmit arbiter
  // ==========================================================================

  typedef enum logic [2:0] {
    TXS_DMA_RD = 3'd0,
    TXS_DMA_WR = 3'd1,
    TXS_WALK   = 3'd2,
    TXS_RING   = 3'd3,
    TXS_INV_WR = 3'd4,
    TXS_MSIX   = 3'd5
  } ebl_tx_source_e;

  localparam int TX_SOURCES = 6;
  localparam int COOKIE_W   = 16;
  localparam int GNT_DEPTH  = 4;

  // Internal tag users
  typedef enum logic [0:0] {
    ITAG_WALK  = 1'b0,
    ITAG_INVAL = 1'b1
  } ebl_itag_dest_e;

  localparam int ITAG_USERS = 2;

  typedef enum logic [2:0] {
    ICPL_OK      = 3'd0,
    ICPL_UR      = 3'd1,
    ICPL_CA      = 3'd2,
    ICPL_POISON  = 3'd3,
    ICPL_BAD     = 3'd4,
    ICPL_TIMEOUT = 3'd5,
    ICPL_FLUSH   = 3'd6
  } ebl_icpl_status_e;

  // Retire reasons
  typedef enum logic [1:0] {
    RET_TIMEOUT = 2'd0,
    RET_FLR     = 2'd1,
    RET_STALE   = 2'd2,
    RET_CANCEL  = 2'd3
  } ebl_retire_e;

  // FLR acknowledges, one per unit
  typedef enum logic [3:0] {
    ACK_MMIO  = 4'd0,
    ACK_MSIX  = 4'd1,
    ACK_ERR   = 4'd2,
    ACK_DMA   = 4'd3,
    ACK_CPL   = 4'd4,
    ACK_TLB   = 4'd5,
    ACK_CTX   = 4'd6,
    ACK_WALK  = 4'd7,
    ACK_INVAL = 4'd8,
    ACK_TX    = 4'd9
  } ebl_ack_unit_e;

  localparam int ACK_UNITS = 10;

endpackage
