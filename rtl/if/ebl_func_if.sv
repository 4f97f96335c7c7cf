// ============================================================================
// ebl_func_if.sv : per-function state and function reset
// ============================================================================

interface ebl_func_if #(
    parameter int NF = 33
);
  import ebl_pkg::*;

  // Registered controller state
  logic                               link_up;
  logic           [NF-1:0]            bme;
  ebl_size_code_t [NF-1:0]            mps;
  ebl_size_code_t [NF-1:0]            mrrs;
  logic           [NF-1:0]            msix_en;
  logic           [NF-1:0]            msix_mask;
  logic           [NF-1:0][RID_W-1:0] rid;

  // Function reset and acknowledges
  logic           [NF-1:0]            quiesce;

  modport mgr(
      output link_up,
      output bme,
      output mps,
      output mrrs,
      output msix_en,
      output msix_mask,
      output rid,
      output quiesce
  );

  modport unit(
      input link_up,
      input bme,
      input mps,
      input mrrs,
      input msix_en,
      input msix_mask,
      input rid,
      input quiesce
  );

  modport monitor(
      input link_up,
      input bme,
      input mps,
      input mrrs,
      input msix_en,
      input msix_mask,
      input rid,
      input quiesce
  );
endinterface
