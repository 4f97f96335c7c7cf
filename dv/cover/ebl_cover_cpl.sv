// ============================================================================
// ebl_cover_cpl.sv : cover points of the completion tag state
// ============================================================================

module ebl_cover_cpl
  import ebl_pkg::*;
#(
    parameter int CTX_IDX_W = 10
) (
    input logic clk,
    input logic rst_n,

    input logic          [SEGS-1:0]                c_valid,
    input logic          [SEGS-1:0]                c_first,
    input logic          [SEGS-1:0][CTX_IDX_W-1:0] c_tag,
    input logic          [SEGS-1:0]                lane_event,
    input ebl_err_code_e [SEGS-1:0]                lane_code
);

  // ==========================================================================
  // Bad completions by lane
  // ==========================================================================

  covergroup cg_bad_cpl with function sample (logic lane, ebl_err_code_e code);
    lane_cp : coverpoint lane {
      bins lane0 = {1'b0};
      bins lane1 = {1'b1};
    }
    kind_cp : coverpoint code {
      bins ur       = {ERR_CPL_UR};
      bins ca       = {ERR_CPL_CA};
      bins crs      = {ERR_CPL_CRS};
      bins poisoned = {ERR_CPL_POISONED};
      bins bad      = {ERR_CPL_BAD};
      bins unexpect = {ERR_CPL_UNEXPECT};
    }
    kind_x_lane : cross kind_cp, lane_cp;
  endgroup

  cg_bad_cpl bad_cpl = new();

  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < SEGS; l++) begin
        if (lane_event[l]) begin
          bad_cpl.sample(1'(l), lane_code[l]);
        end
      end
    end
  end

  // ==========================================================================
  // Same-tag completions
  // ==========================================================================

  covergroup cg_same_tag with function sample (logic both_first);
    same_beat_cp : coverpoint both_first {
      bins two_completions = {1'b1};
    }
  endgroup

  cg_same_tag same_tag = new();

  always @(posedge clk) begin
    if (rst_n && (c_valid == '1) && (c_tag[0] == c_tag[1])) begin
      same_tag.sample(c_first == '1);
    end
  end

endmodule

bind ebl_cpl_buf_tags ebl_cover_cpl #(
    .CTX_IDX_W(CTX_IDX_W)
) u_cover_cpl (
    .clk       (clk),
    .rst_n     (rst_n),
    .c_valid   (c_valid),
    .c_first   (c_first),
    .c_tag     (c_tag),
    .lane_event(lane_event),
    .lane_code (lane_code)
);
