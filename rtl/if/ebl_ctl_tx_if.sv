// ============================================================================
// ebl_ctl_tx_if.sv : controller transmit stream
// ============================================================================

interface ebl_ctl_tx_if;
  import ebl_pkg::*;

  logic                           valid;
  logic                           ready;
  logic [  SEGS-1:0]              sop;
  logic [  SEGS-1:0]              eop;
  logic [  SEGS-1:0][DWIDX_W-1:0] last_dw;
  logic [  SEGS-1:0][  HDR_W-1:0] hdr;
  logic [BEAT_W-1:0]              data;

  modport packer(
      output valid,
      output sop,
      output eop,
      output last_dw,
      output hdr,
      output data,
      input ready
  );

  modport ctl(
      input valid,
      input sop,
      input eop,
      input last_dw,
      input hdr,
      input data,
      output ready
  );
endinterface
