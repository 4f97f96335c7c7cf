// ============================================================================
// ebl_cpl_buf_icpl.sv : internal completion forwarder
// ============================================================================

module ebl_cpl_buf_icpl
  import ebl_pkg::*;
#(
    parameter int NUM_TAGS  = 512,
    parameter int DONE_SRCS = SEGS + 1,
    parameter int ITAGS     = INT_TAGS,
    parameter int ITAG_W    = $clog2(ITAGS),
    parameter int CTX_IDX_W = $clog2(NUM_TAGS + ITAGS)
) (
    input logic clk,
    input logic rst_n,

    // Finished tags. Source 0 is the retire lane and source 1 + s is lane s.
    input logic             [DONE_SRCS-1:0]             done,
    input logic             [DONE_SRCS-1:0]             done_internal,
    input logic             [DONE_SRCS-1:0][ITAG_W-1:0] done_itag,
    input ebl_icpl_status_e [DONE_SRCS-1:0]             done_status,
    input logic             [DONE_SRCS-1:0]             done_silent,
    input logic             [DONE_SRCS-1:0]             done_quarantine,
    input logic             [DONE_SRCS-1:0]             done_dest,
    input logic             [DONE_SRCS-1:0][FUNC_W-1:0] done_func,
    input logic             [     SEGS-1:0][ SEG_W-1:0] line,

    // answers
    output logic                         walk_valid,
    output logic             [TAG_W-1:0] walk_tag,
    output ebl_icpl_status_e             walk_status,
    output logic             [SEG_W-1:0] walk_data,
    output logic                         inval_valid,
    output logic             [TAG_W-1:0] inval_tag,
    output ebl_icpl_status_e             inval_status,
    output logic             [SEG_W-1:0] inval_data,

    // internal tags given back
    output logic                 release_now,
    output logic [CTX_IDX_W-1:0] release_now_tag,
    output logic                 release_valid,
    output logic [    TAG_W-1:0] release_tag,
    output logic                 release_quarantine,
    output logic [   FUNC_W-1:0] release_func
);

  // ==========================================================================
  // Answers waiting, one entry per internal tag
  // ==========================================================================

  logic             [ ITAGS-1:0]             pend;
  logic             [ ITAGS-1:0]             pend_next;
  ebl_icpl_status_e [ ITAGS-1:0]             pend_status;
  logic             [ ITAGS-1:0]             pend_silent;
  logic             [ ITAGS-1:0]             pend_quarantine;
  logic             [ ITAGS-1:0]             pend_dest;
  logic             [ ITAGS-1:0]             pend_lane;
  logic             [ ITAGS-1:0][FUNC_W-1:0] pend_func;
  logic                                      next_found;
  logic             [ITAG_W-1:0]             next_idx;
  logic             [ ITAGS-1:0]             pop_onehot;
  logic                                      pop_found;
  logic             [ITAG_W-1:0]             pop_idx;

  // The lowest pending tag is found on the next state of pend and
  // registered, so the pop leaves flops instead of a 128-bit search.
  always_comb begin
    pend_next = pend & ~pop_onehot;
    for (int s = 0; s < DONE_SRCS; s++) begin
      if (done[s] && done_internal[s]) begin
        pend_next[done_itag[s]] = 1'b1;
      end
    end
  end

  ebl_ffs2 #(
      .N(ITAGS)
  ) u_pop_ffs (
      .vec  (pend_next),
      .found(next_found),
      .idx  (next_idx)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend       <= '0;
      pop_onehot <= '0;
      pop_found  <= 1'b0;
      pop_idx    <= '0;
    end else begin
      pend       <= pend_next;
      pop_onehot <= '0;
      if (next_found) begin
        pop_onehot[next_idx] <= 1'b1;
      end
      pop_found <= next_found;
      pop_idx   <= next_idx;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < DONE_SRCS; s++) begin
      if (done[s] && done_internal[s]) begin
        pend_status[done_itag[s]]     <= done_status[s];
        pend_silent[done_itag[s]]     <= done_silent[s];
        pend_quarantine[done_itag[s]] <= done_quarantine[s];
        pend_dest[done_itag[s]]       <= done_dest[s];
        pend_lane[done_itag[s]]       <= (s == DONE_SRCS - 1);
        pend_func[done_itag[s]]       <= done_func[s];
      end
    end
  end

  // ==========================================================================
  // Lines, one RAM per lane
  // ==========================================================================

  logic [SEGS-1:0][SEG_W-1:0] line_rdata;

  for (genvar l = 0; l < SEGS; l++) begin : g_line
    ebl_ram_1r1w #(
        .WIDTH(SEG_W),
        .DEPTH(ITAGS)
    ) u_line (
        .clk  (clk),
        .we   (done[l+1] && done_internal[l+1] && done_status[l+1] == ICPL_OK),
        .waddr(done_itag[l+1]),
        .wdata(line[l]),
        .re   (pop_found),
        .raddr(pop_idx),
        .rdata(line_rdata[l])
    );
  end

  // ==========================================================================
  // Answer
  // ==========================================================================

  logic                          out_valid;
  logic             [ITAG_W-1:0] out_idx;
  ebl_icpl_status_e              out_status;
  logic                          out_silent;
  logic                          out_dest;
  logic                          out_lane;
  logic             [ TAG_W-1:0] out_tag;
  logic             [ SEG_W-1:0] out_data;

  assign release_now     = pop_found;
  assign release_now_tag = CTX_IDX_W'(NUM_TAGS) + CTX_IDX_W'(pop_idx);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= pop_found;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_found) begin
      out_idx            <= pop_idx;
      out_status         <= pend_status[pop_idx];
      out_silent         <= pend_silent[pop_idx];
      out_dest           <= pend_dest[pop_idx];
      out_lane           <= pend_lane[pop_idx];
      release_quarantine <= pend_quarantine[pop_idx];
      release_func       <= pend_func[pop_idx];
    end
  end

  assign out_tag       = TAG_W'(NUM_TAGS) + TAG_W'(out_idx);
  assign out_data      = (out_status != ICPL_OK) ? '0 : out_lane ? line_rdata[1] : line_rdata[0];
  assign release_valid = out_valid;
  assign release_tag   = out_tag;

  assign walk_valid   = out_valid && !out_silent && (out_dest == ITAG_WALK);
  assign walk_tag     = out_tag;
  assign walk_status  = out_status;
  assign walk_data    = out_data;
  assign inval_valid  = out_valid && !out_silent && (out_dest == ITAG_INVAL);
  assign inval_tag    = out_tag;
  assign inval_status = out_status;
  assign inval_data   = out_data;

endmodule
