// ============================================================================
// ebl_inval_exec.sv : command execution, epochs and fence
// ============================================================================

module ebl_inval_exec
  import ebl_pkg::*;
#(
    parameter  int NF     = 33,
    localparam int IDX_W  = 12,
    localparam int FIDX_W = (NF > 1) ? $clog2(NF) : 1
) (
    input logic clk,
    input logic rst_n,

    ebl_inv_if.src     inv,
    ebl_fence_if.inval fence,

    // ring state
    input logic [NF-1:0]            bme,
    input logic [NF-1:0]            cmd_live,
    input logic [NF-1:0]            cmd_pending,
    input logic [NF-1:0][IDX_W-1:0] cmd_head,
    input logic [NF-1:0]            line_ready,

    // line read
    output logic              line_re,
    output logic [FIDX_W-1:0] line_raddr,
    input  logic [ SEG_W-1:0] line_rdata,

    // outcomes
    output logic         [    NF-1:0] inv_advance,
    output logic         [    NF-1:0] parked,
    output logic                      err_valid,
    output logic         [FUNC_W-1:0] err_func,
    output ebl_cmd_err_e              err_kind,
    output logic                      wait_valid,
    output logic         [FUNC_W-1:0] wait_func,
    output logic         [  PA_W-1:0] wait_addr,
    output logic         [  DW_W-1:0] wait_value,
    output logic                      wait_irq,
    output logic         [ VEC_W-1:0] wait_vector,
    input  logic         [    NF-1:0] wait_end,

    output logic [NF-1:0] exec_idle
);

  // A lookup compared in the cycle of a flip is counted under the old epoch
  // only two cycles later, and its count is visible one cycle after that.
  // The first sample of noncur_idle that is trusted is therefore taken
  // EPOCH_SETTLE cycles after the flip, one cycle later than needed.
  localparam int EPOCH_SETTLE = 4;
  localparam int SETTLE_W     = $clog2(EPOCH_SETTLE + 1);
  localparam int CMD_W        = $bits(ebl_cmd_t);
  localparam int CMD_SLOT_W   = 2;
  localparam int ORDER_W      = 6;

  // ==========================================================================
  // Selection by function
  // ==========================================================================

  // Bit of a function vector
  function automatic logic bit_of(input logic [NF-1:0] vec, input logic [FUNC_W-1:0] idx);
    logic value;
    value = 1'b0;
    for (int f = 0; f < NF; f++) begin
      if (idx == FUNC_W'(f)) begin
        value = vec[f];
      end
    end
    return value;
  endfunction

  function automatic logic [CMD_SLOT_W-1:0] slot_of(input logic [NF-1:0][CMD_SLOT_W-1:0] words,
                                                    input logic [FUNC_W-1:0] idx);
    logic [CMD_SLOT_W-1:0] value;
    value = '0;
    for (int f = 0; f < NF; f++) begin
      if (idx == FUNC_W'(f)) begin
        value = words[f];
      end
    end
    return value;
  endfunction

  // ==========================================================================
  // Fence state
  // ==========================================================================

  logic [NF-1:0]               busy;
  logic [NF-1:0]               fence_ok;
  logic [NF-1:0][SETTLE_W-1:0] settle;
  logic [NF-1:0]               flip;

  always_comb begin
    for (int f = 0; f < NF; f++) begin
      flip[f] = inv.valid && (inv.func == FUNC_W'(f));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inv.epoch <= '0;
      settle    <= '0;
      fence_ok  <= '0;
    end else begin
      inv.epoch <= inv.epoch ^ flip;
      for (int f = 0; f < NF; f++) begin
        if (flip[f]) begin
          settle[f] <= SETTLE_W'(EPOCH_SETTLE - 1);
        end else if (settle[f] != '0) begin
          settle[f] <= settle[f] - 1'b1;
        end
        fence_ok[f] <= fence.noncur_idle[f] && (settle[f] == '0) && !flip[f];
      end
    end
  end

  // ==========================================================================
  // Pick
  // ==========================================================================

  logic [    NF-1:0] eligible;
  logic [    NF-1:0] pick_onehot;
  logic              pick_valid;
  logic [FIDX_W-1:0] pick_idx;

  always_comb begin
    for (int f = 0; f < NF; f++) begin
      eligible[f] = cmd_live[f] && bme[f] && cmd_pending[f] && line_ready[f] && !busy[f]
          && (!parked[f] || fence_ok[f]);
    end
  end

  ebl_rr_arb #(
      .N(NF)
  ) u_pick (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (eligible),
      .advance  (1'b1),
      .gnt      (pick_onehot),
      .gnt_valid(pick_valid),
      .gnt_idx  (pick_idx)
  );

  // ==========================================================================
  // Read and select
  // ==========================================================================

  logic                                      read_valid;
  logic     [    FIDX_W-1:0]                 read_func;
  logic                                      select_valid;
  logic     [    FIDX_W-1:0]                 select_func;
  logic     [CMD_SLOT_W-1:0]                 select_slot;
  logic                                      decode_valid;
  logic     [    FIDX_W-1:0]                 decode_func;
  logic     [CMD_SLOT_W-1:0]                 decode_slot;
  ebl_cmd_t                                  decode_cmd;
  logic     [        NF-1:0][CMD_SLOT_W-1:0] head_slot;

  always_comb begin
    for (int f = 0; f < NF; f++) begin
      head_slot[f] = cmd_head[f][CMD_SLOT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid   <= 1'b0;
      select_valid <= 1'b0;
      decode_valid <= 1'b0;
    end else begin
      read_valid   <= pick_valid;
      select_valid <= read_valid;
      decode_valid <= select_valid;
    end
  end

  always_ff @(posedge clk) begin
    read_func   <= pick_idx;
    select_func <= read_func;
    select_slot <= slot_of(head_slot, FUNC_W'(read_func));
    decode_func <= select_func;
    decode_slot <= select_slot;
    decode_cmd  <= line_rdata[CMD_W*select_slot+:CMD_W];
  end

  assign line_re    = read_valid;
  assign line_raddr = read_func;

  // ==========================================================================
  // Decode
  // ==========================================================================

  typedef enum logic [2:0] {
    ACT_NONE,
    ACT_CANCEL,
    ACT_ERROR,
    ACT_PARK,
    ACT_INV,
    ACT_WAIT
  } action_e;

  action_e                    action;
  ebl_cmd_err_e               check_err;
  logic                       still_ok;
  logic         [  VPN_W-1:0] range_mask;
  logic         [  VPN_W-1:0] cmd_vpn;
  logic         [ORDER_W-1:0] cmd_order;

  assign cmd_vpn   = decode_cmd.addr[PAGE_SHIFT+:VPN_W];
  assign cmd_order = decode_cmd.dw1[ORDER_W-1:0];

  always_comb begin
    for (int i = 0; i < VPN_W; i++) begin
      range_mask[i] = ORDER_W'(i) < cmd_order;
    end
  end

  always_comb begin
    check_err = CMD_ERR_NONE;
    case (decode_cmd.opcode)
      CMD_INV_PASID, CMD_INV_FUNC: begin
        if (decode_cmd.rsvd0 != '0) begin
          check_err = CMD_ERR_RSVD;
        end
      end
      CMD_INV_RANGE: begin
        if ((decode_cmd.rsvd0 != '0) || (decode_cmd.dw1[31:ORDER_W] != '0)
            || (decode_cmd.addr[PA_W-1:VA_W] != '0)) begin
          check_err = CMD_ERR_RSVD;
        end else if ((decode_cmd.addr[PAGE_SHIFT-1:0] != '0) || (int'(cmd_order) > VPN_W)
                     || ((cmd_vpn & range_mask) != '0)) begin
          check_err = CMD_ERR_RANGE;
        end
      end
      CMD_WAIT: begin
        if (decode_cmd.rsvd0 != '0) begin
          check_err = CMD_ERR_RSVD;
        end else if (decode_cmd.addr[1:0] != '0) begin
          check_err = CMD_ERR_RANGE;
        end
      end
      default: check_err = CMD_ERR_OPCODE;
    endcase
  end

  // The ring may have been stopped or flushed while the command was read.
  assign still_ok = bit_of(cmd_live & line_ready & cmd_pending, FUNC_W'(decode_func))
      && (slot_of(head_slot, FUNC_W'(decode_func)) == decode_slot);

  always_comb begin
    action = ACT_NONE;
    if (decode_valid) begin
      if (!still_ok) begin
        action = ACT_CANCEL;
      end else if (check_err != CMD_ERR_NONE) begin
        action = ACT_ERROR;
      end else if (!bit_of(fence_ok, FUNC_W'(decode_func))) begin
        action = ACT_PARK;
      end else if (decode_cmd.opcode == CMD_WAIT) begin
        action = ACT_WAIT;
      end else begin
        action = ACT_INV;
      end
    end
  end

  // ==========================================================================
  // Outcome
  // ==========================================================================

  logic              done_valid;
  logic [FIDX_W-1:0] done_func;
  logic              done_wait;
  logic              park_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inv.valid  <= 1'b0;
      err_valid  <= 1'b0;
      wait_valid <= 1'b0;
      done_valid <= 1'b0;
      park_valid <= 1'b0;
    end else begin
      inv.valid  <= (action == ACT_INV);
      err_valid  <= (action == ACT_ERROR);
      wait_valid <= (action == ACT_WAIT);
      done_valid <= (action != ACT_NONE);
      park_valid <= (action == ACT_PARK);
    end
  end

  always_ff @(posedge clk) begin
    done_func   <= decode_func;
    done_wait   <= (action == ACT_WAIT);
    err_func    <= FUNC_W'(decode_func);
    err_kind    <= check_err;
    inv.func    <= FUNC_W'(decode_func);
    inv.pasid   <= decode_cmd.pasid;
    inv.vpn     <= (decode_cmd.opcode == CMD_INV_RANGE) ? cmd_vpn : '0;
    inv.order   <= (decode_cmd.opcode == CMD_INV_RANGE) ? cmd_order : '0;
    wait_func   <= FUNC_W'(decode_func);
    wait_addr   <= decode_cmd.addr;
    wait_value  <= decode_cmd.dw1;
    wait_irq    <= decode_cmd.irq;
    wait_vector <= decode_cmd.vector;
    case (decode_cmd.opcode)
      CMD_INV_RANGE: inv.kind <= INV_RANGE;
      CMD_INV_FUNC:  inv.kind <= INV_FUNC;
      default:       inv.kind <= INV_PASID;
    endcase
  end

  // ==========================================================================
  // Per-function busy and parked
  // ==========================================================================

  // A function is busy from its pick until its command is done, so it has
  // at most one command in execution. A WAIT stays busy until its status
  // write has been accepted or the ring is stopped.
  always_comb begin
    for (int f = 0; f < NF; f++) begin
      inv_advance[f] = inv.valid && (inv.func == FUNC_W'(f));
      exec_idle[f]   = !busy[f] && !parked[f];
    end
  end

  always_ff @(posedge clk) begin
    for (int f = 0; f < NF; f++) begin
      if (!rst_n) begin
        busy[f]   <= 1'b0;
        parked[f] <= 1'b0;
      end else begin
        if (pick_valid && (pick_idx == FIDX_W'(f))) begin
          busy[f] <= 1'b1;
        end else if ((done_valid && !done_wait && (done_func == FIDX_W'(f))) || wait_end[f]) begin
          busy[f] <= 1'b0;
        end

        if (!cmd_live[f]) begin
          parked[f] <= 1'b0;
        end else if (done_valid && (done_func == FIDX_W'(f))) begin
          parked[f] <= park_valid;
        end
      end
    end
  end

  logic unused_exec;
  assign unused_exec = ^pick_onehot;

endmodule
