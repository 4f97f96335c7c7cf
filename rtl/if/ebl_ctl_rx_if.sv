// ============================================================================
// ebl_ctl_rx_if.sv : controller receive stream
// ============================================================================

interface ebl_ctl_rx_if;
  import ebl_pkg::*;

  logic                           valid;
  logic                           ready;
  logic [  SEGS-1:0]              sop;
  logic [  SEGS-1:0]              eop;
  logic [  SEGS-1:0][DWIDX_W-1:0] last_dw;
  logic [  SEGS-1:0][  HDR_W-1:0] hdr;
  logic [  SEGS-1:0][ FUNC_W-1:0] func;
  logic [  SEGS-1:0][  BAR_W-1:0] bar;
  logic [BEAT_W-1:0]              data;
  logic                           np_ready;

  modport ctl(
      output valid,
      output sop,
      output eop,
      output last_dw,
      output hdr,
      output func,
      output bar,
      output data,
      input ready,
      input np_ready
  );

  modport parser(
      input valid,
      input sop,
      input eop,
      input last_dw,
      input hdr,
      input func,
      input bar,
      input data,
      output ready,
      output np_ready
  );
endinterface
