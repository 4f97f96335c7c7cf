// ============================================================================
// ebl_dma_front.sv : AXI address acceptance and request checks
// ============================================================================

module ebl_dma_front
  import ebl_pkg::*;
  import ebl_dma_pkg::*;
#(
    parameter int NF       = 33,
    parameter int NUM_VFS  = 32,
    parameter int DESC_D_W = 84
) (
    input logic clk,
    input logic rst_n,

    // read and write address channels
    input  logic                   arvalid,
    output logic                   arready,
    input  logic [   DMA_ID_W-1:0] arid,
    input  logic [ DMA_ADDR_W-1:0] araddr,
    input  logic [  AXI_LEN_W-1:0] arlen,
    input  logic [ AXI_SIZE_W-1:0] arsize,
    input  logic [AXI_BURST_W-1:0] arburst,
    input  logic [ DMA_USER_W-1:0] aruser,
    input  logic                   awvalid,
    output logic                   awready,
    input  logic [   DMA_ID_W-1:0] awid,
    input  logic [ DMA_ADDR_W-1:0] awaddr,
    input  logic [  AXI_LEN_W-1:0] awlen,
    input  logic [ AXI_SIZE_W-1:0] awsize,
    input  logic [AXI_BURST_W-1:0] awburst,
    input  logic [ DMA_USER_W-1:0] awuser,
    output logic [         NF-1:0] rd_avail,
    output logic [         NF-1:0] wr_avail,

    // function state and limits
    input logic [          NF-1:0]                   bme,
    input logic [          NF-1:0]                   quiesce,
    input logic                                      reset_quar,
    input logic [  TICK_CNT_W-1:0]                   tick_count,
    input logic [          NF-1:0][DESC_COUNT_W-1:0] desc_quota,
    input logic [          NF-1:0][DESC_COUNT_W-1:0] desc_used,
    input logic                                      desc_found,
    input logic [      DESC_W-1:0]                   desc_index,
    input logic [          NF-1:0][LINE_COUNT_W-1:0] wline_quota,
    input logic [          NF-1:0][LINE_COUNT_W-1:0] wline_rsv,
    input logic [LINE_COUNT_W-1:0]                   wline_rsv_total,
    input logic                                      wq_room,
    input logic                                      reject_room,

    // responses given back
    input logic                bdone_valid,
    input logic [DMA_ID_W-1:0] bdone_id,
    input logic                bdone_reject,
    input logic                slot_free_valid,
    input logic [  SLOT_W-1:0] slot_free,

    // Accepted request
    output logic                  desc_alloc,
    output logic [    FUNC_W-1:0] desc_alloc_func,
    output logic                  acc_valid,
    output logic [    DESC_W-1:0] acc_desc,
    output logic [    FUNC_W-1:0] acc_func,
    output logic                  acc_write,
    output logic                  acc_err,
    output logic [TICK_CNT_W-1:0] acc_stamp,
    output logic [  DESC_D_W-1:0] acc_data,

    // Read slot open
    output logic                     open_valid,
    output logic [       SLOT_W-1:0] open_slot,
    output logic [     DMA_ID_W-1:0] open_id,
    output logic [    AXI_LEN_W-1:0] open_len,
    output logic [LINE_OFFSET_W-1:0] open_addr,
    output logic [       FUNC_W-1:0] open_func,
    output logic                     reject_arm,

    // Write order and lines
    output logic                     wq_push,
    output logic [       DESC_W-1:0] wq_desc,
    output logic [    AXI_LEN_W-1:0] wq_len,
    output logic [LINE_OFFSET_W-1:0] wq_offset,
    output logic                     wq_sink,
    output logic                     wq_reject,
    output logic [     DMA_ID_W-1:0] wq_id,
    output logic                     lrsv_valid,
    output logic [       FUNC_W-1:0] lrsv_func,
    output logic [ LINE_COUNT_W-1:0] lrsv_count,

    // write order counters
    output logic [NF-1:0][ORDER_COUNT_W-1:0] wr_accepted
);

  localparam int FIDX_W = (NF > 1) ? $clog2(NF) : 1;

  // Upper function bits are zero for a valid function.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FIDX_W-1:0] fi(input logic [FUNC_W-1:0] f);
    return ({1'b0, f} < (FUNC_W + 1)'(NF)) ? FIDX_W'(f) : '0;
  endfunction

  function automatic logic fbit(input logic [NF-1:0] vec, input logic [FUNC_W-1:0] f);
    return vec[fi(f)];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Address channels
  // ==========================================================================

  // The handshake is the acceptance. A request that cannot be taken waits on
  // the channel with its ready low, so its deadline starts when it is taken.
  localparam int REJ_MAX        = 4;
  localparam int IDS            = 1 << DMA_ID_W;
  localparam int READ_COUNT_W   = $clog2(RD_SLOTS + 1);
  localparam int WRITE_COUNT_W  = $clog2(WR_SLOTS + 1);
  localparam int REJECT_COUNT_W = $clog2(REJ_MAX + 1);
  localparam int PAGE_LINES     = 1 << LINE_INDEX_W;
  localparam int LINE_SUM_W     = LINE_COUNT_W + 1;
  localparam int DESC_SUM_W     = DESC_COUNT_W + 1;

  typedef struct packed {
    logic [DMA_ID_W-1:0]    id;
    logic [DMA_ADDR_W-1:0]  addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
    logic [DMA_USER_W-1:0]  user;
  } ax_t;

  ax_t  ar;
  ax_t  aw;
  logic ar_take;
  logic aw_take;
  logic open;

  assign ar      = '{arid, araddr, arlen, arsize, arburst, aruser};
  assign aw      = '{awid, awaddr, awlen, awsize, awburst, awuser};
  assign open    = rst_n && !reset_quar;
  assign arready = ar_take;
  assign awready = aw_take;

  // ==========================================================================
  // ID ownership and slots
  // ==========================================================================

  logic [      RD_SLOTS-1:0]                    slot_map;
  logic                                         slot_found;
  logic [        SLOT_W-1:0]                    slot_index;
  logic [      RD_SLOTS-1:0][     DMA_ID_W-1:0] slot_id;
  logic [           IDS-1:0][ READ_COUNT_W-1:0] rd_id_count;
  logic [           IDS-1:0][       FUNC_W-1:0] rd_id_func;
  logic [           IDS-1:0][WRITE_COUNT_W-1:0] wr_id_count;
  logic [           IDS-1:0][       FUNC_W-1:0] wr_id_func;
  logic [ WRITE_COUNT_W-1:0]                    wr_out;
  logic [REJECT_COUNT_W-1:0]                    reject_out;

  ebl_ffs2 #(
      .N    (RD_SLOTS),
      .GROUP(16)
  ) u_slot_ffs (
      .vec  (slot_map),
      .found(slot_found),
      .idx  (slot_index)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  // A burst must stay inside its 4 KB page.
  function automatic logic shape_bad(input logic [LINE_INDEX_W-1:0] line,
                                     input logic [AXI_LEN_W-1:0] len,
                                     input logic [AXI_SIZE_W-1:0] size,
                                     input logic [AXI_BURST_W-1:0] burst);
    return burst != BURST_INCR || size != AXI_SIZE_W'(DMA_SIZE) || (LINE_COUNT_W'(line) + LINE_COUNT_W'(len)) > LINE_COUNT_W'(PAGE_LINES - 1);
  endfunction

  logic [      FUNC_W-1:0] ar_func;
  logic [      FUNC_W-1:0] aw_func;
  logic                    ar_known;
  logic                    aw_known;
  logic                    ar_reject;
  logic                    aw_reject;
  logic                    ar_err;
  logic                    aw_err;
  logic                    ar_id_ok;
  logic                    aw_id_ok;
  logic                    ar_desc_ok;
  logic                    aw_desc_ok;
  logic                    aw_lines_ok;
  logic                    ar_ready;
  logic                    aw_ready;
  logic                    prefer_aw;
  logic [LINE_COUNT_W-1:0] aw_lines;

  assign ar_func  = ar.user[DMA_USER_W-1-:FUNC_W];
  assign aw_func  = aw.user[DMA_USER_W-1-:FUNC_W];
  assign ar_known = (int'(ar_func) <= NUM_VFS);
  assign aw_known = (int'(aw_func) <= NUM_VFS);
  assign aw_lines = LINE_COUNT_W'(aw.len) + 1'b1;

  always_comb begin
    ar_reject = !ar_known || fbit(quiesce, ar_func);
    aw_reject = !aw_known || fbit(quiesce, aw_func);
    ar_err = shape_bad(ar.addr[PAGE_SHIFT-1:LINE_OFFSET_W], ar.len, ar.size, ar.burst) ||
        !fbit(bme, ar_func);
    aw_err = shape_bad(aw.addr[PAGE_SHIFT-1:LINE_OFFSET_W], aw.len, aw.size, aw.burst) ||
        !fbit(bme, aw_func);

    ar_id_ok = (rd_id_count[ar.id] == '0) || (rd_id_func[ar.id] == ar_func);
    aw_id_ok = (wr_id_count[aw.id] == '0) || (!aw_reject && wr_id_func[aw.id] == aw_func);
    ar_desc_ok = desc_found && (desc_used[fi(ar_func)] < desc_quota[fi(ar_func)]);
    aw_desc_ok = desc_found && (desc_used[fi(aw_func)] < desc_quota[fi(aw_func)]);
    aw_lines_ok = aw_err ||
        ((LINE_SUM_W'(wline_rsv[fi(aw_func)]) + LINE_SUM_W'(aw_lines) <=
          LINE_SUM_W'(wline_quota[fi(aw_func)])) &&
         (LINE_SUM_W'(wline_rsv_total) + LINE_SUM_W'(aw_lines) <= LINE_SUM_W'(WLINES)));

    ar_ready = open && arvalid && slot_found && ar_id_ok && (ar_reject ? reject_room : ar_desc_ok);
    aw_ready = open && awvalid && wq_room && aw_id_ok && (wr_out < WRITE_COUNT_W'(WR_SLOTS))
            && (aw_reject ? (reject_out < REJECT_COUNT_W'(REJ_MAX)) : (aw_desc_ok && aw_lines_ok));

    ar_take = ar_ready && (!aw_ready || !prefer_aw);
    aw_take = aw_ready && !ar_take;
  end

  assign desc_alloc      = (ar_take && !ar_reject) || (aw_take && !aw_reject);
  assign desc_alloc_func = ar_take ? ar_func : aw_func;

  // ==========================================================================
  // Acceptance
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_aw   <= 1'b0;
      slot_map    <= '1;
      rd_id_count <= '0;
      wr_id_count <= '0;
      wr_out      <= '0;
      reject_out  <= '0;
      wr_accepted <= '0;
    end else begin
      if (ar_take || aw_take) begin
        prefer_aw <= ar_take;
      end

      // Read slots and ID owners
      if (ar_take) begin
        slot_map[slot_index] <= 1'b0;
        slot_id[slot_index]  <= ar.id;
        rd_id_func[ar.id]    <= ar_func;
      end
      if (slot_free_valid) begin
        slot_map[slot_free] <= 1'b1;
      end
      if (ar_take && !(slot_free_valid && slot_id[slot_free] == ar.id)) begin
        rd_id_count[ar.id] <= rd_id_count[ar.id] + 1'b1;
      end
      if (slot_free_valid && !(ar_take && slot_id[slot_free] == ar.id)) begin
        rd_id_count[slot_id[slot_free]] <= rd_id_count[slot_id[slot_free]] - 1'b1;
      end

      // Write ID owners
      if (aw_take) begin
        wr_id_func[aw.id] <= aw_func;
      end
      if (aw_take && !(bdone_valid && bdone_id == aw.id)) begin
        wr_id_count[aw.id] <= wr_id_count[aw.id] + 1'b1;
      end
      if (bdone_valid && !(aw_take && bdone_id == aw.id)) begin
        wr_id_count[bdone_id] <= wr_id_count[bdone_id] - 1'b1;
      end
      wr_out <= wr_out + WRITE_COUNT_W'(aw_take) - WRITE_COUNT_W'(bdone_valid);
      reject_out <= reject_out + REJECT_COUNT_W'(aw_take && aw_reject) - REJECT_COUNT_W'(bdone_valid && bdone_reject);

      for (int f = 0; f < NF; f++) begin
        if (aw_take && !aw_reject && aw_func == FUNC_W'(f)) begin
          wr_accepted[f] <= wr_accepted[f] + 1'b1;
        end
      end
    end
  end

  // Request to the queues
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_valid  <= 1'b0;
      open_valid <= 1'b0;
      reject_arm <= 1'b0;
    end else begin
      acc_valid  <= desc_alloc;
      open_valid <= ar_take;
      reject_arm <= ar_take && ar_reject;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      acc_desc  <= desc_index;
      acc_func  <= ar_func;
      acc_write <= 1'b0;
      acc_err   <= ar_err;
      acc_stamp <= tick_count;
      acc_data  <= {ar.addr, ar.user[PASID_W-1:0], ar.len, slot_index};
      open_slot <= slot_index;
      open_id   <= ar.id;
      open_len  <= ar.len;
      open_addr <= ar.addr[LINE_OFFSET_W-1:0];
      open_func <= ar_func;
    end else if (aw_take) begin
      acc_desc  <= desc_index;
      acc_func  <= aw_func;
      acc_write <= 1'b1;
      acc_err   <= aw_err;
      acc_stamp <= tick_count;
      acc_data  <= {aw.addr, aw.user[PASID_W-1:0], aw.len, aw.id};
    end
  end

  // Write order at acceptance
  assign wq_push    = aw_take;
  assign wq_desc    = desc_index;
  assign wq_len     = aw.len;
  assign wq_offset  = aw.addr[LINE_OFFSET_W-1:0];
  assign wq_sink    = aw_reject || aw_err;
  assign wq_reject  = aw_reject;
  assign wq_id      = aw.id;
  assign lrsv_valid = aw_take && !aw_reject && !aw_err;
  assign lrsv_func  = aw_func;
  assign lrsv_count = aw_lines;

  // ==========================================================================
  // Availability
  // ==========================================================================

  // A request on the channel counts as taken, so that an engine which picks
  // its next request in the cycle of a handshake sees the function full.
  logic rd_shared_room;
  logic wr_shared_room;

  assign rd_shared_room = open && desc_found && slot_found;
  assign wr_shared_room = open && desc_found && wq_room && (wr_out < WRITE_COUNT_W'(WR_SLOTS))
                       && (LINE_SUM_W'(wline_rsv_total) + LINE_SUM_W'(BURST_MAX_TAGS) <= LINE_SUM_W'(WLINES));

  always_comb begin
    for (int f = 0; f < NF; f++) begin
      logic desc_one;
      logic desc_two;
      logic lines_one;
      logic lines_two;
      logic ar_offered;
      logic aw_offered;
      desc_one = (desc_used[f] < desc_quota[f]);
      desc_two = (DESC_SUM_W'(desc_used[f]) + DESC_SUM_W'(1) < DESC_SUM_W'(desc_quota[f]));
      lines_one = (LINE_SUM_W'(wline_rsv[f]) + LINE_SUM_W'(BURST_MAX_TAGS) <= LINE_SUM_W'(wline_quota[f]));
      lines_two = (LINE_SUM_W'(wline_rsv[f]) + LINE_SUM_W'(2 * BURST_MAX_TAGS) <= LINE_SUM_W'(wline_quota[f]));
      ar_offered = arvalid && (ar_func == FUNC_W'(f));
      aw_offered = awvalid && (aw_func == FUNC_W'(f));
      rd_avail[f] = rd_shared_room && !quiesce[f] && desc_one && (!ar_offered || desc_two);
      wr_avail[f] = wr_shared_room && !quiesce[f] && desc_one && lines_one
                 && (!aw_offered || (desc_two && lines_two));
    end
  end

endmodule
