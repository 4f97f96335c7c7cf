// ============================================================================
// ebl_cpl_monitor.svh : completions taken at the receive port
// ============================================================================

  typedef struct {
    longint at;
    ebl_tlp tlp;
  } seen_t;

  // Each completion is stamped with clock_edges at its last beat, because the
  // cycle counter can be read before or after its increment at the same edge.
  seen_t  received[$];
  ebl_tlp rx_open;

  always @(posedge tb_top.clk) begin
    if (!tb_top.rst_n) begin
      rx_open = null;
    end else if (tb_top.rx_valid && tb_top.rx_ready) begin
      for (int s = 0; s < SEGS; s++) begin
        if (tb_top.rx_sop[s]) begin
          rx_open = new();
          rx_open.unpack(tb_top.rx_hdr[HDR_W * s +: HDR_W]);
        end
        if (tb_top.rx_eop[s] && rx_open != null) begin
          if (rx_open.is_cpl()) received.push_back('{clock_edges, rx_open});
          rx_open = null;
        end
      end
    end
  end
