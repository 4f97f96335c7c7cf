// ============================================================================
// ebl_cover_tags.sv : cover points of the tag quarantine
// ============================================================================

module ebl_cover_tags
  import ebl_pkg::*;
#(
    parameter int TAGS = 576
) (
    input logic clk,
    input logic rst_n,

    input logic             qexit_found,
    input logic [TAG_W-1:0] qexit_tag,
    input logic [ TAGS-1:0] held,
    input logic [ TAGS-1:0] retired,
    input logic [ TAGS-1:0] dropped,

    input logic [SEGS-1:0]            release_valid,
    input logic [SEGS-1:0][TAG_W-1:0] release_tag,
    input logic [SEGS-1:0]            release_quar
);

  // ==========================================================================
  // Quarantine end
  // ==========================================================================

  typedef enum logic [1:0] {
    END_TIME,
    END_LATE_CPL
  } quar_end_e;

  // A held tag leaves when its retire has passed, which is not a quarantine.
  // A retired or dropped tag released by its terminating completion is freed
  // without quarantine.
  covergroup cg_quarantine with function sample (quar_end_e how);
    end_cp : coverpoint how {
      bins by_time     = {END_TIME};
      bins by_late_cpl = {END_LATE_CPL};
    }
  endgroup

  cg_quarantine quarantine = new();

  always @(posedge clk) begin
    if (rst_n && qexit_found && !held[qexit_tag]) begin
      quarantine.sample(END_TIME);
    end
    for (int s = 0; s < SEGS; s++) begin
      if (rst_n && release_valid[s] && !release_quar[s] && int'(release_tag[s]) < TAGS
          && (retired[release_tag[s]] || dropped[release_tag[s]])) begin
        quarantine.sample(END_LATE_CPL);
      end
    end
  end

endmodule

bind ebl_dma_tags ebl_cover_tags #(
    .TAGS(TAGS)
) u_cover_tags (
    .clk          (clk),
    .rst_n        (rst_n),
    .qexit_found  (qexit_found),
    .qexit_tag    (qexit_tag),
    .held         (held),
    .retired      (retired),
    .dropped      (dropped),
    .release_valid(release_valid),
    .release_tag  (release_tag),
    .release_quar (release_quar)
);
