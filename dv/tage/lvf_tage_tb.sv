// TAGE-SC unit testbench

module lvf_tage_tb;

  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
  import lvf_tb_common_pkg::*;
  import lvf_tage_tb_pkg::*;

  localparam int unsigned ERROR_LIMIT = 20;
  localparam longint unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned WALK_ROWS = 256;
  localparam int unsigned STALL_MAX = 20;
  localparam int unsigned RECENT_BLOCKS = 400;
  localparam int unsigned HIST_STATE_W = $bits(hist_state_t);
  localparam int unsigned TAGE_META_BITS = 32;
  localparam int unsigned SC_META_BITS = 48;

  // Reference model

  import "DPI-C" function void lvf_tage_ref_power_up();
  import "DPI-C" function void lvf_tage_ref_cycle(
    input  int                        rst_n,
    input  int                        init_valid,
    input  int                        init_row,
    input  int                        cfg_tage,
    input  int                        cfg_sc,
    input  int                        s0_valid,
    input  int                        s0_id,
    input  longint                    s0_pc,
    input  bit     [HIST_STATE_W-1:0] s0_hist,
    input  int                        s1_advance,
    input  int                        base_taken,
    input  int                        train_valid,
    input  longint                    train_pc,
    input  bit     [HIST_STATE_W-1:0] train_hist,
    input  int                        br_valid,
    input  int                        br_taken,
    input  int                        train_tage_meta,
    input  longint                    train_sc_meta,
    input  int                        train_meta_cycle,
    output int                        out_valid,
    output int                        out_id,
    output int                        out_taken,
    output int                        out_tage_meta,
    output longint                    out_sc_meta
  );
  import "DPI-C" function int lvf_tage_ref_errors();
  import "DPI-C" function string lvf_tage_ref_message();
  import "DPI-C" function longint lvf_tage_ref_coverage(input int event_id);
  import "DPI-C" function int lvf_tage_ref_state(input int which);
  import "DPI-C" function string lvf_tage_ref_last();
  import "DPI-C" function int lvf_tage_ref_useful_at(
    input longint                    pc,
    input bit     [HIST_STATE_W-1:0] hist,
    input int                        table_number,
    input int                        slot
  );

  // Coverage events of the model
  typedef enum int {
    EV_LOOKUP,
    EV_S3,
    EV_HIT,
    EV_PROVIDER0,
    EV_PROVIDER1,
    EV_PROVIDER2,
    EV_PROVIDER3,
    EV_ALT_HIT,
    EV_ALT_USED,
    EV_WEAK_OWN,
    EV_ALLOC0,
    EV_ALLOC1,
    EV_ALLOC2,
    EV_ALLOC3,
    EV_ALLOC_SECOND,
    EV_ALLOC_NONE_FREE,
    EV_ALLOC_AGED,
    EV_USEFUL_UP,
    EV_USEFUL_DOWN,
    EV_USE_ALT_UP,
    EV_USE_ALT_DOWN,
    EV_USE_ALT_NEGATIVE,
    EV_USEFUL_RESET,
    EV_SC_CONFIDENT,
    EV_SC_OVERRIDE,
    EV_SC_TRAIN,
    EV_THETA_UP,
    EV_THETA_DOWN,
    EV_SAME_CYCLE_WRITE,
    EV_LAST_CYCLE_WRITE,
    EV_STALE_META,
    EV_WAIT_WRITE,
    EV_PACKET,
    EV_TRAINED_SLOT,
    EV_CFG_OFF,
    EV_CFG_TAGE_ONLY,
    EV_CFG_BOTH,
    EV_FINAL_DIFFERS_BASE,
    EV_BOTH_SLOTS_ONE_TABLE,
    EV_USE_ALT_TWICE,
    EV_USE_ALT_SATURATED,
    EV_SC_TWICE,
    EV_SC_SATURATED,
    EV_COUNT
  } event_e;

  // Clock, reset and DUT

  logic                             clk;
  logic                             rst_n;
  logic                             init_valid;
  logic        [    INIT_ROW_W-1:0] init_row;
  logic                             cfg_tage;
  logic                             cfg_sc;
  logic                             s0_valid;
  vaddr_t                           s0_pc;
  hist_state_t                      s0_hist;
  logic                             s1_advance;
  logic        [               1:0] s1_base_taken;
  logic        [               1:0] s3_taken;
  logic        [TAGE_META_BITS-1:0] s3_tage_meta;
  logic        [  SC_META_BITS-1:0] s3_sc_meta;
  logic                             train_valid;
  vaddr_t                           train_pc;
  hist_state_t                      train_hist;
  logic        [               1:0] train_br_valid;
  logic        [               1:0] train_br_taken;
  logic        [TAGE_META_BITS-1:0] train_tage_meta;
  logic        [  SC_META_BITS-1:0] train_sc_meta;

  lvf_tage_sc dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_valid     (init_valid),
      .init_row       (init_row),
      .cfg_tage       (cfg_tage),
      .cfg_sc         (cfg_sc),
      .s0_valid       (s0_valid),
      .s0_pc          (s0_pc),
      .s0_hist        (s0_hist),
      .s1_advance     (s1_advance),
      .s1_base_taken  (s1_base_taken),
      .s3_taken       (s3_taken),
      .s3_tage_meta   (s3_tage_meta),
      .s3_sc_meta     (s3_sc_meta),
      .train_valid    (train_valid),
      .train_pc       (train_pc),
      .train_hist     (train_hist),
      .train_br_valid (train_br_valid),
      .train_br_taken (train_br_taken),
      .train_tage_meta(train_tage_meta),
      .train_sc_meta  (train_sc_meta)
  );

  `include "lvf_tb_run.svh"

  // Run state

  tb_rng     rng;
  tb_program prog;

  `include "lvf_tage_harness.svh"
  `include "lvf_tage_tests.svh"

endmodule
