// ============================================================================
// ebl_tb_pkg.sv : channels and settings shared by the testbench models
// ============================================================================

package ebl_tb_pkg;

  import ebl_pkg::*;
  import ebl_ref_pkg::*;

  // ==========================================================================
  // Channels between the models
  // ==========================================================================

  // controller receive side: host requests in order, completions beside them
  ebl_tlp host_requests[$];
  ebl_tlp host_completions[$];

  // controller transmit side, every TLP the block sent, in order
  ebl_tlp block_tlps[$];

  // completions the block returned for host requests, by tag
  ebl_tlp host_replies[int][$];

  // ==========================================================================
  // Root-complex settings
  // ==========================================================================

  // 0.5 us to 3 us at 533 MHz
  int latency_min   = 267;
  int latency_max   = 1600;
  int max_cpl_bytes = 256;
  int split_pct     = 50;
  int shuffle_pct   = 0;

  typedef enum int {
    INJ_NONE,
    INJ_DROP,
    INJ_LATE,
    INJ_POISON,
    INJ_UR,
    INJ_CA,
    INJ_UR_PARTIAL,
    INJ_BAD_BC,
    INJ_BAD_LA,
    INJ_BAD_LEN,
    INJ_DUP,
    INJ_BAD_TAG,
    INJ_BAD_RID
  } ebl_inject_e;

  localparam int INJ_KINDS = 13;

  // one in inject_rate DMA reads gets a random error, 0 for none
  int          inject_rate;
  ebl_inject_e inject_kinds[$];
  ebl_inject_e inject_next[$];
  int          inject_func = -1;
  int          injected[INJ_KINDS];
  longint      late_cycles;

  // ==========================================================================
  // Controller settings
  // ==========================================================================

  int rx_gap_pct      = 10;
  int rx_host_pct     = 50;
  int rx_idle_pct     = 5;
  int tx_ready_pct    = 90;
  int err_ready_pct   = 70;
  int credit_delay_min = 4;
  int credit_delay_max = 40;
  int bme_grace       = 64;

  // link rate in thousandths of a byte a cycle, 0 for none
  int link_rate_milli = 0;

  // the same for the transmit direction alone, used when link_rate_milli is 0
  int tx_rate_milli = 0;

  // ==========================================================================
  // Engine settings
  // ==========================================================================

  int  rready_pct     = 90;
  int  bready_pct     = 90;
  bit  honour_avail   = 1;
  int  mm_ready_pct   = 80;
  int  mm_latency_min = 1;
  int  mm_latency_max = 20;

endpackage
