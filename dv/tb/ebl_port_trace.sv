// ============================================================================
// ebl_port_trace.sv : handshake trace of the transmit and DMA write ports
// ============================================================================

module ebl_port_trace
  import ebl_pkg::*;
  import ebl_ref_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,

  input  logic                    tx_valid,
  input  logic                    tx_ready,
  input  logic [SEGS-1:0]         tx_sop,
  input  logic [SEGS-1:0]         tx_eop,
  input  logic [SEGS*HDR_W-1:0]   tx_hdr,

  input  logic                    awvalid,
  input  logic                    awready,
  input  logic [DMA_ID_W-1:0]     awid,
  input  logic [DMA_ADDR_W-1:0]   awaddr,
  input  logic [AXI_LEN_W-1:0]    awlen,
  input  logic [DMA_USER_W-1:0]   awuser,
  input  logic                    wvalid,
  input  logic                    wready,
  input  logic                    wlast,
  input  logic                    bvalid,
  input  logic                    bready,
  input  logic [DMA_ID_W-1:0]     bid,
  input  logic [1:0]              bresp
);

  // Lines carry clock_edges, the edge count of the model's write checks,
  // because the cycle counter can be read before or after its increment.
  bit enabled;
  bit b_offered;

  initial enabled = $test$plusargs("port_trace");

  always @(posedge clk) begin
    if (enabled) begin
      if (!rst_n) begin
        b_offered = 1'b0;
      end else begin
        // transmit beats
        if (tx_valid && tx_ready) begin
          for (int s = 0; s < SEGS; s++) begin
            if (tx_sop[s]) begin
              ebl_tlp tlp;
              tlp = new();
              tlp.unpack(tx_hdr[HDR_W * s +: HDR_W]);
              $display("PORT %0d tx sop seg %0d eop %0b %s", clock_edges, s, tx_eop[s],
                       tlp.sprint());
            end else if (tx_eop[s]) begin
              $display("PORT %0d tx eop seg %0d", clock_edges, s);
            end
          end
        end

        // DMA write channels
        if (awvalid && awready)
          $display("PORT %0d aw id %0d addr %h len %0d user %h", clock_edges, awid, awaddr, awlen,
                   awuser);
        if (wvalid && wready && wlast) $display("PORT %0d w last", clock_edges);
        if (bvalid && !b_offered)
          $display("PORT %0d b offer id %0d resp %0d", clock_edges, bid, bresp);
        if (bvalid && bready)
          $display("PORT %0d b taken id %0d resp %0d", clock_edges, bid, bresp);
        b_offered = bvalid && !bready;
      end
    end
  end

endmodule
