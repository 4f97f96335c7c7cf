// ============================================================================
// ebl_dma_wbuf.sv : write data lines and strobe checks
// ============================================================================

module ebl_dma_wbuf
  import ebl_pkg::*;
  import ebl_dma_pkg::*;
#(
    parameter int NF      = 33,
    parameter int WINFO_W = 24
) (
    input logic clk,
    input logic rst_n,

    // write data channel
    input  logic                  wvalid,
    output logic                  wready,
    input  logic [DMA_DATA_W-1:0] wdata,
    input  logic [DMA_STRB_W-1:0] wstrb,
    input  logic                  wlast,

    // accepted writes in AW order
    input  logic                     wq_push,
    input  logic [       DESC_W-1:0] wq_desc,
    input  logic [    AXI_LEN_W-1:0] wq_len,
    input  logic [LINE_OFFSET_W-1:0] wq_offset,
    input  logic                     wq_sink,
    input  logic                     wq_reject,
    input  logic [     DMA_ID_W-1:0] wq_id,
    output logic                     wq_room,

    // Line reservation and return
    input  logic                                      lrsv_valid,
    input  logic [      FUNC_W-1:0]                   lrsv_func,
    input  logic [LINE_COUNT_W-1:0]                   lrsv_count,
    input  logic                                      lfree_valid,
    input  logic [     WLINE_W-1:0]                   lfree_line,
    input  logic [      FUNC_W-1:0]                   lfree_func,
    output logic [          NF-1:0][LINE_COUNT_W-1:0] wline_rsv,
    output logic [LINE_COUNT_W-1:0]                   wline_rsv_total,

    // Line reads
    input  logic                               rd_en,
    input  logic [   WLINE_W-1:0]              rd_line,
    output logic                               rd_grant,
    output logic [DMA_DATA_W-1:0]              rd_data,
    output logic [    WLINES-1:0][WLINE_W-1:0] line_next,

    // write data complete
    output logic               dd_valid,
    output logic [ DESC_W-1:0] dd_desc,
    output logic [WINFO_W-1:0] dd_info,

    // Rejected writes
    output logic                reject_valid,
    input  logic                reject_ready,
    output logic [DMA_ID_W-1:0] reject_id
);

  // ==========================================================================
  // Write order queue
  // ==========================================================================

  localparam int WQ_DEPTH = 16;
  localparam int WQ_W     = DESC_W + AXI_LEN_W + 7 + 2 + DMA_ID_W;
  localparam int POS_W    = 7;

  typedef struct packed {
    logic [DESC_W-1:0]        desc;
    logic [AXI_LEN_W-1:0]     len;
    logic [LINE_OFFSET_W-1:0] offset;
    logic                     sink;
    logic                     reject;
    logic [DMA_ID_W-1:0]      id;
  } wq_t;

  wq_t                           wq_head;
  logic [            WLINES-1:0] line_free;
  logic                          line_found;
  logic [           WLINE_W-1:0] line_pick;
  logic                          line_take;
  logic                          wq_empty;
  logic [$clog2(WQ_DEPTH+1)-1:0] wq_count;
  logic                          beat;
  logic                          beat_last;
  logic [         AXI_LEN_W-1:0] beat_count;

  // Unused library outputs
  /* verilator lint_off PINCONNECTEMPTY */
  ebl_sync_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(WQ_DEPTH)
  ) u_wq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (wq_push),
      .push_data({wq_desc, wq_len, wq_offset, wq_sink, wq_reject, wq_id}),
      .full     (),
      .pop      (beat && beat_last),
      .pop_data (wq_head),
      .empty    (wq_empty),
      .count    (wq_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign wq_room   = (int'(wq_count) < WQ_DEPTH - 1);
  assign wready    = rst_n && !wq_empty && (wq_head.sink || line_found);
  assign beat      = wvalid && wready;
  assign beat_last = (beat_count == wq_head.len);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_count <= '0;
    end else if (beat) begin
      beat_count <= beat_last ? '0 : beat_count + 1'b1;
    end
  end

  // ==========================================================================
  // Line allocation
  // ==========================================================================

  ebl_ffs2 #(
      .N    (WLINES),
      .GROUP(16)
  ) u_line_ffs (
      .vec  (line_free),
      .found(line_found),
      .idx  (line_pick)
  );

  assign line_take = beat && !wq_head.sink;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_free       <= '1;
      wline_rsv       <= '0;
      wline_rsv_total <= '0;
    end else begin
      if (line_take) begin
        line_free[line_pick] <= 1'b0;
      end
      if (lfree_valid) begin
        line_free[lfree_line] <= 1'b1;
      end
      for (int f = 0; f < NF; f++) begin
        wline_rsv[f] <= wline_rsv[f]
                      + ((lrsv_valid && lrsv_func == FUNC_W'(f)) ? lrsv_count : '0)
                      - LINE_COUNT_W'(lfree_valid && lfree_func == FUNC_W'(f));
      end
      wline_rsv_total <= wline_rsv_total + (lrsv_valid ? lrsv_count : '0) - LINE_COUNT_W'(lfree_valid);
    end
  end

  // ==========================================================================
  // Beat register
  // ==========================================================================

  logic                     w1_valid;
  logic                     w1_first;
  logic                     w1_last;
  logic                     w1_wlast;
  logic [   DMA_DATA_W-1:0] w1_data;
  logic [   DMA_STRB_W-1:0] w1_strb;
  logic [      WLINE_W-1:0] w1_line;
  logic [       DESC_W-1:0] w1_desc;
  logic [LINE_OFFSET_W-1:0] w1_offset;
  logic                     w1_sink;
  logic                     w1_reject;
  logic [     DMA_ID_W-1:0] w1_id;
  logic                     w1_store;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w1_valid <= 1'b0;
    end else begin
      w1_valid <= beat;
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      w1_first  <= (beat_count == '0);
      w1_last   <= beat_last;
      w1_wlast  <= wlast;
      w1_data   <= wdata;
      w1_strb   <= wstrb;
      w1_line   <= line_pick;
      w1_desc   <= wq_head.desc;
      w1_offset <= wq_head.offset;
      w1_sink   <= wq_head.sink;
      w1_reject <= wq_head.reject;
      w1_id     <= wq_head.id;
    end
  end

  assign w1_store = w1_valid && !w1_sink;

  // ==========================================================================
  // Strobe checks
  // ==========================================================================

  // Only the first and last beats may be partial, each contiguous and
  // reaching the burst's other beats, so a burst is one byte range.
  logic                  low_found;
  logic [     POS_W-1:0] low_pos;
  logic                  high_found;
  logic [     POS_W-1:0] high_rev;
  logic [DMA_STRB_W-1:0] strb_rev;
  logic                  suffix;
  logic                  prefix;
  logic                  single_run;
  logic                  beat_ok;

  always_comb begin
    for (int i = 0; i < DMA_STRB_W; i++) begin
      strb_rev[i] = w1_strb[DMA_STRB_W-1-i];
    end
  end

  ebl_ffs2 #(
      .N    (DMA_STRB_W),
      .GROUP(16)
  ) u_low_ffs (
      .vec  (w1_strb),
      .found(low_found),
      .idx  (low_pos)
  );

  ebl_ffs2 #(
      .N    (DMA_STRB_W),
      .GROUP(16)
  ) u_high_ffs (
      .vec  (strb_rev),
      .found(high_found),
      .idx  (high_rev)
  );

  always_comb begin
    logic [DMA_STRB_W-1:0] starts;
    logic                  any;
    logic                  many;
    suffix = w1_strb[DMA_STRB_W-1]
          && ((w1_strb[DMA_STRB_W-2:0] & ~w1_strb[DMA_STRB_W-1:1]) == '0);
    prefix = w1_strb[0]
          && ((w1_strb[DMA_STRB_W-1:1] & ~w1_strb[DMA_STRB_W-2:0]) == '0);
    starts = w1_strb & ~{w1_strb[DMA_STRB_W-2:0], 1'b0};
    any    = 1'b0;
    many   = 1'b0;
    for (int i = 0; i < DMA_STRB_W; i++) begin
      many = many || (any && starts[i]);
      any  = any || starts[i];
    end
    single_run = any && !many;

    if (w1_first && w1_last) begin
      beat_ok = single_run;
    end else if (w1_first) begin
      beat_ok = suffix;
    end else if (w1_last) begin
      beat_ok = prefix;
    end else begin
      beat_ok = &w1_strb;
    end
    if (w1_first && low_pos < w1_offset) begin
      beat_ok = 1'b0;
    end
    if (w1_wlast != w1_last || !low_found || !high_found) begin
      beat_ok = 1'b0;
    end
  end

  // ==========================================================================
  // Data store and links
  // ==========================================================================

  logic [WLINE_W-1:0] first_line;
  logic [WLINE_W-1:0] prev_line;
  logic [  POS_W-1:0] start_pos;
  logic               strobe_err;

  always_ff @(posedge clk) begin
    if (w1_store && !w1_first) begin
      line_next[prev_line] <= w1_line;
    end
  end

  always_ff @(posedge clk) begin
    if (w1_valid) begin
      prev_line <= w1_line;
      if (w1_first) begin
        first_line <= w1_line;
        start_pos  <= low_pos;
        strobe_err <= !beat_ok;
      end else begin
        strobe_err <= strobe_err || !beat_ok;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dd_valid <= 1'b0;
    end else begin
      dd_valid <= w1_valid && w1_last && !w1_reject;
    end
  end

  always_ff @(posedge clk) begin
    if (w1_valid && w1_last) begin
      dd_desc <= w1_desc;
      dd_info <= {
        w1_first ? w1_line : first_line,
        w1_first ? low_pos : start_pos,
        POS_W'(DMA_STRB_W - 1) - high_rev,
        (w1_first ? 1'b0 : strobe_err) || !beat_ok,
        !w1_sink
      };
    end
  end

  logic reject_empty;

  // Unused library outputs
  /* verilator lint_off PINCONNECTEMPTY */
  ebl_sync_fifo #(
      .WIDTH(DMA_ID_W),
      .DEPTH(4)
  ) u_reject_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (w1_valid && w1_last && w1_reject),
      .push_data(w1_id),
      .full     (),
      .pop      (reject_valid && reject_ready),
      .pop_data (reject_id),
      .empty    (reject_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign reject_valid = !reject_empty;

  // ==========================================================================
  // Line RAM, two single-port banks
  // ==========================================================================

  // A stored beat has its bank first, and a line read waits a cycle on the
  // same bank.
  localparam int LINE_BANKS = 2;

  logic [LINE_BANKS-1:0][DMA_DATA_W-1:0] bank_rdata;
  logic                                  rd_bank_q;

  assign rd_grant = rd_en && !(w1_store && w1_line[0] == rd_line[0]);

  for (genvar b = 0; b < LINE_BANKS; b++) begin : g_bank
    logic write_here;
    logic read_here;
    assign write_here = w1_store && w1_line[0] == 1'(b);
    assign read_here  = rd_grant && rd_line[0] == 1'(b);

    ebl_ram_1rw #(
        .WIDTH(DMA_DATA_W),
        .DEPTH(WLINES / LINE_BANKS)
    ) u_line_ram (
        .clk  (clk),
        .en   (write_here || read_here),
        .we   (write_here),
        .addr (write_here ? w1_line[WLINE_W-1:1] : rd_line[WLINE_W-1:1]),
        .wdata(w1_data),
        .rdata(bank_rdata[b])
    );
  end

  always_ff @(posedge clk) begin
    if (rd_grant) begin
      rd_bank_q <= rd_line[0];
    end
  end

  assign rd_data = bank_rdata[rd_bank_q];

endmodule
