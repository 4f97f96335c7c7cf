// ============================================================================
// ebl_dma_rd_issue.sv : per-function read issue lists
// ============================================================================

module ebl_dma_rd_issue
  import ebl_pkg::*;
  import ebl_dma_pkg::*;
#(
    parameter int NF       = 33,
    parameter int NUM_TAGS = 512,
    parameter int MRD_W    = 71
) (
    input logic clk,
    input logic rst_n,

    input logic [NF-1:0] bme,
    input logic [NF-1:0] quiesce,

    // reads whose context is written
    input logic              push_valid,
    // DMA tags stay below NUM_TAGS, so the upper tag bits are never read.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ TAG_W-1:0] push_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [FUNC_W-1:0] push_func,
    input logic [ MRD_W-1:0] push_info,

    // tags retired while listed
    input logic             stale_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [TAG_W-1:0] stale_tag,
    /* verilator lint_on UNUSEDSIGNAL */

    // transmit source
    output logic [      NF-1:0] rdy,
    input  logic                gnt,
    input  logic [  FUNC_W-1:0] gnt_func,
    output logic                req_valid,
    input  logic                req_ready,
    output logic [  FUNC_W-1:0] req_func,
    output logic [    PA_W-1:0] req_addr,
    output logic [   LEN_W-1:0] req_len,
    output logic [    BE_W-1:0] req_first_be,
    output logic [    BE_W-1:0] req_last_be,
    output logic [   TAG_W-1:0] req_tag,
    output logic                req_ns,
    output logic [COOKIE_W-1:0] req_cookie,

    // Hand-off and flush
    output logic             sent_valid,
    output logic [TAG_W-1:0] sent_tag,
    output logic             flush_valid,
    output logic [TAG_W-1:0] flush_tag,

    output logic [NF-1:0] lists_empty
);

  // ==========================================================================
  // Lists
  // ==========================================================================

  localparam int DTAG_W = $clog2(NUM_TAGS);
  localparam int FIDX_W = (NF > 1) ? $clog2(NF) : 1;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FIDX_W-1:0] fi(input logic [FUNC_W-1:0] f);
    return ({1'b0, f} < (FUNC_W + 1)'(NF)) ? FIDX_W'(f) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */
  localparam int CNT_W = DTAG_W + 1;
  localparam int REQ_W = MRD_W + TAG_W + FUNC_W;

  // The second entry of every list is held in a register, and a pop reads
  // the link of that entry, so a function can be popped in back-to-back
  // cycles. The link read of the cycle before is forwarded from the RAM.
  logic [    NF-1:0][DTAG_W-1:0] head;
  logic [    NF-1:0][DTAG_W-1:0] second;
  logic [    NF-1:0][DTAG_W-1:0] tail;
  logic [    NF-1:0][ CNT_W-1:0] count;
  logic [    NF-1:0]             flush_cand;
  logic [DTAG_W-1:0]             link_rdata;
  logic                          flush_found;
  logic [FUNC_W-1:0]             flush_func;
  logic                          flush_hold;
  logic                          pop;
  logic [FUNC_W-1:0]             pop_func;
  logic [DTAG_W-1:0]             pop_tag;
  logic [DTAG_W-1:0]             pop_second;
  logic                          link_read;
  logic                          link_wait;
  logic [FUNC_W-1:0]             link_func;

  // ==========================================================================
  // Stale entries
  // ==========================================================================

  // A tag retired while listed is marked here and dropped at its list head
  // like a flush, never granted. The marks of the head and second entries are
  // registered, so the grant sees flops only.
  logic [    NF-1:0]             head_stale;
  logic [    NF-1:0]             second_stale;
  logic [    NF-1:0]             head_hit;
  logic [    NF-1:0]             second_hit;
  logic [    NF-1:0]             second_now;
  logic                          link_stale;
  logic                          pop_stale;
  logic [DTAG_W-1:0]             stale_index;

  assign stale_index = stale_tag[DTAG_W-1:0];

  always_comb begin
    for (int f = 0; f < NF; f++) begin
      head_hit[f]   = stale_valid && head[f] == stale_index;
      second_hit[f] = stale_valid && second[f] == stale_index;
      second_now[f] = second_stale[f] || second_hit[f];
    end
  end

  logic [NUM_TAGS-1:0] stale;

  assign link_stale = stale[link_rdata] || (stale_valid && link_rdata == stale_index);
  assign pop_stale  = (link_wait && link_func == pop_func) ? link_stale : second_now[fi(pop_func)];

  // Only a pushed tag is ever marked, so a push clears its own mark.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale <= '0;
    end else begin
      if (stale_valid) begin
        stale[stale_index] <= 1'b1;
      end
      if (push_valid) begin
        stale[push_tag[DTAG_W-1:0]] <= 1'b0;
      end
    end
  end

  // A flush that lost the link port to a grant holds back the next grant.
  always_comb begin
    for (int f = 0; f < NF; f++) begin
      rdy[f]         = (count[f] != '0) && bme[f] && !quiesce[f] && !head_stale[f] && !flush_hold;
      flush_cand[f]  = (count[f] != '0) && (!bme[f] || quiesce[f] || head_stale[f]);
      lists_empty[f] = (count[f] == '0);
    end
  end

  ebl_ffs2 #(
      .N    (NF),
      .IDX_W(FUNC_W)
  ) u_flush_ffs (
      .vec  (flush_cand),
      .found(flush_found),
      .idx  (flush_func)
  );

  assign pop        = gnt || flush_found;
  assign pop_func   = gnt ? gnt_func : flush_func;
  assign pop_tag    = head[fi(pop_func)];
  assign pop_second = (link_wait && link_func == pop_func) ? link_rdata : second[fi(pop_func)];
  assign link_read  = pop && (count[fi(pop_func)] > CNT_W'(2));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count        <= '0;
      link_wait    <= 1'b0;
      flush_hold   <= 1'b0;
      head_stale   <= '0;
      second_stale <= '0;
    end else begin
      link_wait  <= link_read;
      flush_hold <= gnt && flush_found;
      for (int f = 0; f < NF; f++) begin
        head_stale[f]   <= head_stale[f] || head_hit[f];
        second_stale[f] <= second_stale[f] || second_hit[f];
      end
      if (link_wait) begin
        second[fi(link_func)]       <= link_rdata;
        second_stale[fi(link_func)] <= link_stale;
      end
      for (int f = 0; f < NF; f++) begin
        logic popping;
        logic pushing;
        popping = pop && pop_func == FUNC_W'(f);
        pushing = push_valid && push_func == FUNC_W'(f);
        count[f] <= count[f] - CNT_W'(popping) + CNT_W'(pushing);
        if (pushing) begin
          tail[f] <= push_tag[DTAG_W-1:0];
        end
        if (popping) begin
          if (count[f] == CNT_W'(1)) begin
            head[f]       <= push_tag[DTAG_W-1:0];
            head_stale[f] <= 1'b0;
          end else begin
            head[f]       <= pop_second;
            head_stale[f] <= pop_stale;
          end
          if (count[f] == CNT_W'(2)) begin
            second[f]       <= push_tag[DTAG_W-1:0];
            second_stale[f] <= 1'b0;
          end
        end else if (pushing) begin
          if (count[f] == '0) begin
            head[f]       <= push_tag[DTAG_W-1:0];
            head_stale[f] <= 1'b0;
          end
          if (count[f] == CNT_W'(1)) begin
            second[f]       <= push_tag[DTAG_W-1:0];
            second_stale[f] <= 1'b0;
          end
        end
      end
      if (link_read) begin
        link_func <= pop_func;
      end
    end
  end

  // Links are written behind the second entry only.
  ebl_ram_1r1w #(
      .WIDTH(DTAG_W),
      .DEPTH(NUM_TAGS)
  ) u_link_ram (
      .clk  (clk),
      .we   (push_valid && count[fi(push_func)] >= CNT_W'(2)),
      .waddr(tail[fi(push_func)]),
      .wdata(push_tag[DTAG_W-1:0]),
      .re   (link_read),
      .raddr(pop_second),
      .rdata(link_rdata)
  );

  // ==========================================================================
  // Read requests in grant order
  // ==========================================================================

  logic [ MRD_W-1:0] info;
  logic              grant_q;
  logic [ TAG_W-1:0] grant_tag;
  logic [FUNC_W-1:0] grant_func;
  logic [ REQ_W-1:0] req_data;
  logic              req_empty;

  ebl_ram_1r1w #(
      .WIDTH(MRD_W),
      .DEPTH(NUM_TAGS)
  ) u_info_ram (
      .clk  (clk),
      .we   (push_valid),
      .waddr(push_tag[DTAG_W-1:0]),
      .wdata(push_info),
      .re   (gnt),
      .raddr(pop_tag),
      .rdata(info)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_q <= 1'b0;
    end else begin
      grant_q <= gnt;
    end
  end

  always_ff @(posedge clk) begin
    grant_tag  <= TAG_W'(pop_tag);
    grant_func <= pop_func;
  end

  // Unused library outputs
  /* verilator lint_off PINCONNECTEMPTY */
  ebl_sync_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(GNT_DEPTH)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (grant_q),
      .push_data({info, grant_tag, grant_func}),
      .full     (),
      .pop      (req_valid && req_ready),
      .pop_data (req_data),
      .empty    (req_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic [     PFN_W-1:0] pfn;
  logic [PAGE_SHIFT-1:0] offset;
  logic [     LEN_W-1:0] dwords;
  logic                  ns;

  assign req_valid = !req_empty;
  assign {pfn, offset, dwords, req_first_be, req_last_be, ns, req_tag, req_func} = req_data;
  assign req_addr = PA_W'({pfn, offset});
  assign req_len = dwords;
  assign req_ns = ns;
  assign req_cookie = COOKIE_W'(req_tag);

  assign sent_valid = req_valid && req_ready;
  assign sent_tag = req_tag;
  assign flush_valid = flush_found && !gnt;
  assign flush_tag = TAG_W'(head[fi(flush_func)]);

endmodule
