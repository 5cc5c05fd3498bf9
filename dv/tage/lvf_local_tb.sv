// Local history unit testbench

module lvf_local_tb;

  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
  import lvf_tb_common_pkg::*;

  localparam int unsigned ENTRIES = 32;
  localparam int unsigned PTR_BITS = 6 * ENTRIES;
  localparam int unsigned META_BITS = 68;
  localparam int unsigned META_SLOT_BITS = 34;
  localparam int unsigned FTQ_DEPTH = 64;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam longint unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned HISTORY_BITS = 16;
  localparam int unsigned WINDOW_PARCELS = 16;
  localparam longint unsigned BASE = 64'h8000_0000;
  localparam longint unsigned TWIN_FLIP = 64'h8002;
  localparam longint unsigned RNG_OFFSET = 64'h6A09_E667_F3BC_C909;

  // Reference model

  `include "lvf_local_ref.svh"

  // Coverage events of the model
  typedef enum int {
    LEV_LOOKUP_HIT,
    LEV_USED,
    LEV_NOT_USED_CHOICE,
    LEV_SAME_ENTRY_BOTH_SLOTS,
    LEV_APPEND_TWO_ONE_ENTRY,
    LEV_RESTART,
    LEV_RESTART_TWO_BITS,
    LEV_RESTART_CFI_BIT,
    LEV_OVERRIDE,
    LEV_OVERRIDE_CHANGED_BITS,
    LEV_FULL,
    LEV_WRAP,
    LEV_ALLOC,
    LEV_ALLOC_TWO,
    LEV_ALLOC_SAME_TAG,
    LEV_ALLOC_OVER_CHOICE,
    LEV_CHOICE_UP,
    LEV_CHOICE_DOWN,
    LEV_LT_SAME_ROW,
    LEV_TRAIN_SAME_CYCLE_LOOKUP,
    LEV_LT_STEP,
    LEV_USEFUL_SET,
    LEV_TRY_USEFUL,
    LEV_KEPT_BITS,
    LEV_KEPT_DROPPED,
    LEV_SLOT_MISMATCH,
    LEV_LT_BYPASS,
    LEV_COUNT
  } event_e;

  // Clock, reset and DUT

  logic                      clk;
  logic                      rst_n;
  logic                      cfg_local;
  logic                      s2_block;
  vaddr_t                    s2_pc;
  logic                      s2_ftb_hit;
  ftb_entry_t                s2_entry;
  logic        [        1:0] s2_dir;
  logic        [PTR_BITS-1:0] s1_ptr;
  logic                      full;
  logic        [        1:0] s3_tsc_taken;
  logic                      s3_override;
  logic        [        1:0] s3_taken;
  logic       [META_BITS-1:0] s3_meta;
  logic                      restart_valid;
  logic        [PTR_BITS-1:0] restart_ptr;
  vaddr_t                    restart_start_pc;
  logic        [        1:0] restart_slot_valid;
  logic        [  1:0] [3:0] restart_slot_offset;
  logic                      restart_cfi_valid;
  logic        [        3:0] restart_cfi_offset;
  logic                      restart_cfi_taken;
  cfi_kind_e                 restart_cfi_kind;
  vaddr_t                    restart_cfi_pc;
  logic                      train_valid;
  vaddr_t                    train_pc;
  logic        [  1:0] [3:0] train_offset;
  logic        [        1:0] train_br_valid;
  logic        [        1:0] train_br_taken;
  logic        [PTR_BITS-1:0] train_ptr;
  logic       [META_BITS-1:0] train_meta;

  lvf_local dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_local          (cfg_local),
      .cfg_hist           (1'b1),
      .s2_block           (s2_block),
      .s2_pc              (s2_pc),
      .s2_ftb_hit         (s2_ftb_hit),
      .s2_entry           (s2_entry),
      .s2_dir             (s2_dir),
      .s1_ptr             (s1_ptr),
      .full               (full),
      .s3_tsc_taken       (s3_tsc_taken),
      .s3_override        (s3_override),
      .s3_taken           (s3_taken),
      .s3_meta            (s3_meta),
      .restart_valid      (restart_valid),
      .restart_ptr        (restart_ptr),
      .restart_start_pc   (restart_start_pc),
      .restart_slot_valid (restart_slot_valid),
      .restart_slot_offset(restart_slot_offset),
      .restart_cfi_valid  (restart_cfi_valid),
      .restart_cfi_offset (restart_cfi_offset),
      .restart_cfi_taken  (restart_cfi_taken),
      .restart_cfi_kind   (restart_cfi_kind),
      .restart_cfi_pc     (restart_cfi_pc),
      .train_valid        (train_valid),
      .train_pc           (train_pc),
      .train_offset       (train_offset),
      .train_br_valid     (train_br_valid),
      .train_br_taken     (train_br_taken),
      .train_ptr          (train_ptr),
      .train_meta         (train_meta)
  );

  `include "lvf_tb_run.svh"

  // Random source

  tb_rng rng;

  `include "lvf_local_program.svh"
  `include "lvf_local_harness.svh"
  `include "lvf_local_tests.svh"

endmodule
