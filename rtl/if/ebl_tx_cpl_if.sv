// ============================================================================
// ebl_tx_cpl_if.sv : MMIO completion into the packer
// ============================================================================

interface ebl_tx_cpl_if;
  import ebl_pkg::*;

  logic                         valid;
  logic                         ready;
  ebl_cpl_hdr_t                 hdr;
  logic                         has_data;
  logic         [MM_DATA_W-1:0] data;

  modport src(output valid, output hdr, output has_data, output data, input ready);

  modport arb(input valid, input hdr, input has_data, input data, output ready);
endinterface
