// ============================================================================
// ebl_inval_fence_model.svh : fence model of the invalidation testbench
// ============================================================================

  // ==========================================================================
  // Fence model
  // ==========================================================================

  // lookups sample the epoch and are counted two cycles later
  typedef struct {
    int f;
    bit epoch;
    int gen;
    int count_at;
    int retire_at;
    bit counted;
  } lookup_t;
  lookup_t lookups[$];
  int in_flight[NF][2];
  int gen[NF];
  int count_delay = 2;
  initial if (!$value$plusargs("count_delay=%d", count_delay)) count_delay = 2;
  always_comb
    for (int f = 0; f < NF; f++) fence.noncur_idle[f] = (in_flight[f][!inv.epoch[f]] == 0);

  task automatic stale_request(int f, int hold);
    lookup_t lookup;
    lookup.f = f;
    lookup.epoch = inv.epoch[f];
    lookup.gen = gen[f];
    lookup.count_at = cycle + count_delay;
    lookup.retire_at = cycle + count_delay + hold;
    lookup.counted = 0;
    lookups.push_back(lookup);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int f = 0; f < NF; f++) begin
        if (!quiesce[f] && $urandom_range(99) < lookup_percent) begin
          lookup_t lookup;
          lookup.f = f;
          lookup.epoch = inv.epoch[f];
          lookup.gen = gen[f];
          lookup.count_at = cycle + count_delay;
          lookup.retire_at = cycle + count_delay + $urandom_range(1, hold_max);
          lookup.counted = 0;
          lookups.push_back(lookup);
        end
      end
      for (int i = lookups.size() - 1; i >= 0; i--) begin
        if (!lookups[i].counted && lookups[i].count_at <= cycle) begin
          in_flight[lookups[i].f][lookups[i].epoch]++;
          lookups[i].counted = 1;
        end
        if (lookups[i].counted && lookups[i].retire_at <= cycle) begin
          in_flight[lookups[i].f][lookups[i].epoch]--;
          lookups.delete(i);
        end
      end
      if (inv.valid) begin
        // R2: an epoch flip with a request of the generation before still in flight
        foreach (lookups[i])
        if (lookups[i].f == inv.func)
          `CHECK(lookups[i].gen >= gen[inv.func], $sformatf(
                 "flip of f%0d with a request of gen %0d in flight (now %0d)",
                 inv.func,
                 lookups[i].gen,
                 gen[inv.func]
                 ))
        gen[inv.func]++;
        inv_seen();
      end
    end
  end
