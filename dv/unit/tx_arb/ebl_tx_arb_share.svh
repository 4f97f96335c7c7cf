// ============================================================================
// ebl_tx_arb_share.svh : link sharing phases of the arbiter testbench
// ============================================================================

  // ==========================================================================
  // Link sharing
  // ==========================================================================

  // Three functions of weights 1, 2 and 4 keep 512-byte writes ready and
  // add 512-byte reads at a lower rate, behind a link that takes a beat in
  // four cycles, or behind posted credits for two writes that come back
  // slowly, and with gaps before each write is ready. Each must get 95% of
  // its weight's share of the granted bytes.
  task automatic phase_fairness(input string name, input int link_percent, input int posted_data,
                                input int credit_delay, input int write_gap);
    localparam int FAIR_FUNCS = 3;
    localparam int FAIR_WARMUP = 3000;
    localparam int FAIR_WINDOW = 30000;
    localparam real FAIR_PCT = 95.0;
    int            weights    [FAIR_FUNCS];
    int            weight_sum;
    longint        start_bytes[FAIR_FUNCS];
    longint        moved      [FAIR_FUNCS];
    longint        moved_sum;
    logic   [31:0] rdata;
    logic          err;

    limit_hdr  = '{64, 64, 8};
    limit_data = '{posted_data, 0, 8};
    inf_hdr    = '{0, 0, 0};
    inf_data   = '{0, 1, 0};
    start_phase(name, 2);
    ready_percent    = link_percent;
    req_gap_percent  = 0;
    data_gap_percent = 0;
    return_min       = credit_delay;
    return_max       = credit_delay + 20;
    weights          = '{512, 1024, 2048};
    weight_sum       = 0;
    for (int i = 0; i < FAIR_FUNCS; i++) begin
      reg_access(1'b1, 0, int'(REG_DRR_WEIGHT) + 4 * (i + 1), 32'(weights[i]), rdata, err);
      weight_sum += weights[i];
    end

    for (int c = 0; c < FAIR_WARMUP + FAIR_WINDOW; c++) begin
      if (c == FAIR_WARMUP) begin
        for (int i = 0; i < FAIR_FUNCS; i++) begin
          start_bytes[i] = granted_bytes[i+1];
        end
      end
      for (int i = 0; i < FAIR_FUNCS; i++) begin
        if (pending[TXS_DMA_WR][i+1].size() == 0 && $urandom_range(write_gap) == 0) begin
          add_request(TXS_DMA_WR, i + 1, 1'b1, fresh_addr(1'b0, 0), 128);
        end
        if (pending[TXS_DMA_RD][i+1].size() < 2 && $urandom_range(39) == 0) begin
          add_request(TXS_DMA_RD, i + 1, 1'b0, fresh_addr(1'b0, 0), 128);
        end
      end
      @(posedge clk);
    end

    moved_sum = 0;
    for (int i = 0; i < FAIR_FUNCS; i++) begin
      moved[i] = granted_bytes[i+1] - start_bytes[i];
      moved_sum += moved[i];
    end
    for (int i = 0; i < FAIR_FUNCS; i++) begin
      real share;
      real due;
      share = 100.0 * moved[i] / moved_sum;
      due   = 100.0 * weights[i] / weight_sum;
      $display("  function %0d of weight %0d: %.1f%% of the bytes, its weight gives %.1f%%", i + 1,
               weights[i], share, due);
      if (share < due * FAIR_PCT / 100.0) begin
        fail($sformatf(
             "function %0d of weight %0d got %.1f%% of the bytes, its weight gives %.1f%%",
             i + 1,
             weights[i],
             share,
             due
             ));
      end
    end
    for (int i = 0; i < FAIR_FUNCS; i++) begin
      require_followed(i + 1, FAIR_WINDOW / 2);
    end
    finish_phase(name);
  endtask

  // A function of the smallest weight reads alone for long, then shares the
  // link with another. Its debt must stay bounded, so it is served again
  // soon after the other arrives.
  task automatic phase_lone_debt();
    localparam int LONE_READS = 800;
    localparam int SHARED_READS = 100;
    localparam int SHARED_CYCLES = 300;
    int          first_before;
    int          second_before;
    int          first_moved;
    int          second_moved;
    logic [31:0] rdata;
    logic        err;

    limit_hdr  = '{8, 0, 8};
    limit_data = '{64, 0, 8};
    inf_hdr    = '{0, 1, 0};
    inf_data   = '{0, 1, 0};
    start_phase("debt of a function served alone", 2);
    ready_percent   = 100;
    req_gap_percent = 0;
    reg_access(1'b1, 0, int'(REG_DRR_WEIGHT) + 4, 32'd64, rdata, err);
    reg_access(1'b1, 0, int'(REG_DRR_WEIGHT) + 8, 32'd64, rdata, err);
    for (int i = 0; i < LONE_READS; i++) begin
      add_request(TXS_DMA_RD, 1, 1'b0, fresh_addr(1'b0, 0), 128);
    end
    while (pending[TXS_DMA_RD][1].size() != 0) begin
      @(posedge clk);
    end

    first_before  = grants_seen[TXS_DMA_RD][1];
    second_before = grants_seen[TXS_DMA_RD][2];
    for (int i = 0; i < SHARED_READS; i++) begin
      add_request(TXS_DMA_RD, 1, 1'b0, fresh_addr(1'b0, 0), 128);
      add_request(TXS_DMA_RD, 2, 1'b0, fresh_addr(1'b0, 0), 128);
    end
    repeat (SHARED_CYCLES) @(posedge clk);
    first_moved  = grants_seen[TXS_DMA_RD][1] - first_before;
    second_moved = grants_seen[TXS_DMA_RD][2] - second_before;
    $display("  after the lone run: %0d and %0d reads of equal weights", first_moved, second_moved);
    if (2 * first_moved < second_moved) begin
      fail($sformatf(
           "function served alone got %0d reads beside %0d of an equal weight",
           first_moved,
           second_moved
           ));
    end
    finish_phase("debt of a function served alone");
  endtask

  // Posted data credits for one 512-byte write while other functions of
  // MPS 128 send small writes and reads. The function of MPS 512 must get
  // its share within the link-sharing bound, counted in replenishes. At the
  // smallest weight it still does, but waits thousands of cycles per write.
  task automatic phase_single_maximum(input string name, input int write_gap,
                                      input int large_weight);
    localparam int SINGLE_WARMUP = 2000;
    localparam int SINGLE_WINDOW = 40000;
    localparam int SINGLE_LARGEST = 512;
    localparam int SINGLE_ROUNDS = 2;
    int            weights       [NF];
    longint        start_bytes   [NF];
    longint        moved;
    int            rounds;
    int            worst_gap;
    int            last_grant;
    int            large_grants;
    int            rounds_waited;
    int            worst_rounds;
    logic   [31:0] rdata;
    logic          err;

    limit_hdr  = '{18, 64, 8};
    limit_data = '{32, 0, 8};
    inf_hdr    = '{0, 0, 0};
    inf_data   = '{0, 1, 0};
    start_phase(name, 0);
    func.mps[1]      = 3'd2;
    ready_percent    = 100;
    req_gap_percent  = 0;
    data_gap_percent = 0;
    return_min       = 20;
    return_max       = 40;
    weights          = '{512, large_weight, 512, 1024, 2048};
    for (int f = 1; f < NF; f++) begin
      reg_access(1'b1, 0, int'(REG_DRR_WEIGHT) + 4 * f, 32'(weights[f]), rdata, err);
    end

    rounds        = 0;
    worst_gap     = 0;
    last_grant    = cycle;
    large_grants  = 0;
    rounds_waited = 0;
    worst_rounds  = 0;
    for (int c = 0; c < SINGLE_WARMUP + SINGLE_WINDOW; c++) begin
      if (c == SINGLE_WARMUP) begin
        for (int f = 0; f < NF; f++) begin
          start_bytes[f] = granted_bytes[f];
        end
        rounds        = 0;
        worst_gap     = 0;
        last_grant    = cycle;
        rounds_waited = 0;
        worst_rounds  = 0;
      end
      if (pending[TXS_DMA_WR][1].size() == 0) begin
        add_request(TXS_DMA_WR, 1, 1'b1, fresh_addr(1'b0, 0), SINGLE_LARGEST / 4);
      end
      if (pending[TXS_DMA_RD][1].size() < 2) begin
        add_request(TXS_DMA_RD, 1, 1'b0, fresh_addr(1'b0, 0), 32);
      end
      for (int f = 2; f < NF; f++) begin
        if (pending[TXS_DMA_WR][f].size() < 2 && $urandom_range(write_gap) == 0) begin
          add_request(TXS_DMA_WR, f, 1'b1, fresh_addr(1'b0, $urandom_range(15)), 1 + $urandom_range(
                      15));
        end
        if (pending[TXS_DMA_RD][f].size() < 2 && $urandom_range(15) == 0) begin
          add_request(TXS_DMA_RD, f, 1'b0, fresh_addr(1'b0, 0), 16);
        end
      end
      @(posedge clk);
      if (u_dut.u_drr.replenish_q) begin
        rounds++;
        rounds_waited++;
        if (rounds_waited > worst_rounds) begin
          worst_rounds = rounds_waited;
        end
      end
      if (srcs[TXS_DMA_WR].gnt && srcs[TXS_DMA_WR].gnt_func == FUNC_W'(1)) begin
        large_grants++;
        last_grant    = cycle;
        rounds_waited = 0;
      end else if (cycle - last_grant > worst_gap) begin
        worst_gap = cycle - last_grant;
      end
    end

    $display("  %0d replenishes, %0d writes of %0d bytes, longest wait %0d cycles or %0d rounds",
             rounds, large_grants, SINGLE_LARGEST, worst_gap, worst_rounds);
    if (large_weight >= SINGLE_LARGEST && worst_rounds > SINGLE_ROUNDS) begin
      fail($sformatf("write of %0d bytes waited %0d rounds", SINGLE_LARGEST, worst_rounds));
    end
    for (int f = 1; f < NF; f++) begin
      moved = granted_bytes[f] - start_bytes[f];
      $display("  function %0d of weight %0d: %0d bytes, rounds give %0d, %0d picks on a pass", f,
               weights[f], moved, longint'(rounds) * weights[f], pass_grants[f]);
    end

    // the pass must have been used, and the bound held for every function it covers
    if (pass_grants[1] == 0) begin
      fail("function 1 was never picked out of credit on a pass");
    end
    for (int f = 1; f < NF; f++) begin
      if (weights[f] >= SINGLE_LARGEST) begin
        require_followed(f, SINGLE_WINDOW / 2);
      end
    end
    finish_phase(name);
  endtask

  // Functions of MPS 4 KB, so M is 4 KB, send 4-byte and 4 KB writes and
  // 4-byte reads behind a slow link. The small TLPs leave refunds of almost M
  // waiting in the grant order, and the third function stops for longer than
  // the hold now and then, so its top-up is capped at twice its weight.
  task automatic phase_large_reservations();
    localparam int LARGE_WINDOW = 30000;
    localparam int LARGE_DWS = 1024;
    localparam int BURST_CYCLES = 2000;
    localparam int PAUSE_CYCLES = 300;
    int          weights[NF];
    logic [31:0] rdata;
    logic        err;

    limit_hdr  = '{64, 64, 8};
    limit_data = '{1024, 0, 8};
    inf_hdr    = '{0, 0, 0};
    inf_data   = '{0, 1, 0};
    start_phase("largest reservation of 4 KB", 5);
    ready_percent    = 30;
    req_gap_percent  = 0;
    data_gap_percent = 0;
    return_min       = 10;
    return_max       = 40;
    weights          = '{512, 4096, 8192, 16384, 512};
    for (int f = 1; f < 4; f++) begin
      reg_access(1'b1, 0, int'(REG_DRR_WEIGHT) + 4 * f, 32'(weights[f]), rdata, err);
    end

    for (int c = 0; c < LARGE_WINDOW; c++) begin
      for (int f = 1; f < 4; f++) begin
        if (f == 3 && c % (BURST_CYCLES + PAUSE_CYCLES) >= BURST_CYCLES) begin
          continue;
        end
        if (pending[TXS_DMA_WR][f].size() < 2) begin
          add_request(TXS_DMA_WR, f, 1'b1, fresh_addr(1'b0, 0), $urandom_range(3
                      ) == 0 ? LARGE_DWS : 1);
        end
        if (pending[TXS_DMA_RD][f].size() < 2) begin
          add_request(TXS_DMA_RD, f, 1'b0, fresh_addr(1'b0, 0), 1);
        end
      end
      @(posedge clk);
    end
    for (int f = 1; f < 3; f++) begin
      require_followed(f, LARGE_WINDOW / 2);
    end
    finish_phase("largest reservation of 4 KB");
  endtask
