// BPU unit testbench

module lvf_bpu_tb;

  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
  import lvf_tb_common_pkg::*;
  import lvf_bpu_tb_pkg::*;

  localparam int unsigned ERROR_LIMIT = 20;
  localparam longint unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned FTQ_DEPTH = FTQ_ENTRIES;

  // A 256-bit history buffer would lose bits to the wrong path once more
  // than 256 - 144 of them are in flight, so the full-queue case needs 113
  localparam int unsigned FULL_RESTORE_BITS = 113;

  // Clock, reset and DUT

  logic        clk;
  logic        rst_n;
  vaddr_t      boot_pc;
  logic        start;
  logic        init_done;
  cfg_enable_t cfg;

  lvf_bpu_ftq_if    ftq ();
  lvf_bpu_update_if update ();

  lvf_bpu dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .boot_pc  (boot_pc),
      .start    (start),
      .init_done(init_done),
      .cfg      (cfg),
      .ftq      (ftq.bpu),
      .update   (update.bpu)
  );

  `include "lvf_tb_run.svh"

  // Run state

  tb_rng       rng;
  bpu_ref      model;
  program_t    prog;
  arch_t       arch;
  bit          running;

  // Knobs

  int unsigned enq_ready_percent = 100;
  int unsigned ifu_latency = 5;
  int unsigned ifu_jitter = 2;
  int unsigned be_latency = 3;
  int unsigned be_jitter = 6;
  int unsigned commit_latency = 1;
  int unsigned commit_jitter = 2;
  int unsigned flush_permille = 0;
  int unsigned cfg_toggle_permille = 0;
  int unsigned tage_toggle_permille = 0;
  bit          ifu_hold = 1'b0;
  bit          be_hold = 1'b0;
  bit          commit_hold = 1'b0;
  bit          quiet = 1'b0;
  bit          reset_keeps_packet = 1'b0;
  bit          enq_ready_low_seen;

  // Holds at one block start: the stage stops before that block
  bit          ifu_hold_armed = 1'b0;
  vaddr_t      ifu_hold_pc;
  bit          be_hold_armed = 1'b0;
  vaddr_t      be_hold_pc;

  // Targets of the FTB probe
  bit          probe_set[vaddr_t];

  // Cover counters

  int unsigned cover_enqueue;
  int unsigned cover_s2_override;
  int unsigned cover_s3_override;
  int unsigned cover_stall;
  int unsigned cover_local_stall;
  int unsigned cover_ready_low;
  int unsigned cover_be_mispredict;
  int unsigned cover_be_flush;
  int unsigned cover_ifu_redirect;
  int unsigned cover_detour_redirect;
  int unsigned cover_detour_mispredict;
  int unsigned cover_back_to_back;
  int unsigned cover_restore_zeros;
  int unsigned cover_restore_taken;
  int unsigned cover_restore_not_taken;
  int unsigned cover_ubtb_hit;
  int unsigned cover_nlp_hit;
  int unsigned cover_packets;
  int unsigned cover_ftb_writes;
  int unsigned cover_correct_blocks;
  int unsigned cover_snapshots;
  int unsigned cover_wait;
  int unsigned cover_skip;
  int unsigned cover_full_redirect;
  int unsigned cover_first_cycle_update;
  int unsigned cover_first_cycle_start;
  int unsigned cover_probe_exact;
  int unsigned cover_probes;
  int unsigned cover_bank_full[2];
  int unsigned cover_reset_offer;

  `include "lvf_bpu_programs.svh"
  `include "lvf_bpu_harness.svh"
  `include "lvf_bpu_checks.svh"
  `include "lvf_bpu_tests.svh"

endmodule
