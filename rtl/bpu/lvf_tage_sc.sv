// TAGE-SC direction predictor

module lvf_tage_sc
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
  import lvf_tage_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         init_valid,
    input  logic        [INIT_ROW_W-1:0] init_row,
    input  logic                         cfg_tage,
    input  logic                         cfg_sc,
    input  logic                         s0_valid,
    input  vaddr_t                       s0_pc,
    input  hist_state_t                  s0_hist,
    input  logic                         s1_advance,
    input  logic        [  BR_SLOTS-1:0] s1_base_taken,
    output logic        [  BR_SLOTS-1:0] s3_taken,
    output tage_meta_t                   s3_tage_meta,
    output sc_meta_t                     s3_sc_meta,
    input  logic                         train_valid,
    input  vaddr_t                       train_pc,
    input  hist_state_t                  train_hist,
    input  logic        [  BR_SLOTS-1:0] train_br_valid,
    input  logic        [  BR_SLOTS-1:0] train_br_taken,
    input  tage_meta_t                   train_tage_meta,
    input  sc_meta_t                     train_sc_meta
);

  logic                      s0_go;
  logic                      s1_go;
  logic                      train_go;
  logic       [BR_SLOTS-1:0] s2_base_taken;
  tage_meta_t                s2_tage_meta;
  logic       [BR_SLOTS-1:0] s2_confident;
  logic       [BR_SLOTS-1:0] s2_sc_taken;
  sc_meta_t                  s2_sc_meta;
  logic       [BR_SLOTS-1:0] s2_taken;

  // Take nothing in while reset or the walk is on
  assign s0_go    = rst_n && !init_valid && s0_valid;
  assign s1_go    = rst_n && s1_advance;
  assign train_go = rst_n && !init_valid && train_valid;

  lvf_tage u_tage (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_valid    (init_valid),
      .init_row      (init_row),
      .s0_valid      (s0_go),
      .s0_pc         (s0_pc),
      .s0_hist       (s0_hist),
      .s1_advance    (s1_go),
      .s1_base_taken (s1_base_taken),
      .s2_base_taken (s2_base_taken),
      .s2_meta       (s2_tage_meta),
      .train_valid   (train_go),
      .train_pc      (train_pc),
      .train_hist    (train_hist),
      .train_br_valid(train_br_valid),
      .train_br_taken(train_br_taken),
      .train_meta    (train_tage_meta)
  );

  lvf_sc u_sc (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_valid     (init_valid),
      .init_row       (init_row),
      .s0_valid       (s0_go),
      .s0_pc          (s0_pc),
      .s0_hist        (s0_hist),
      .s2_tage_meta   (s2_tage_meta),
      .s2_confident   (s2_confident),
      .s2_sc_taken    (s2_sc_taken),
      .s2_meta        (s2_sc_meta),
      .train_valid    (train_go),
      .train_pc       (train_pc),
      .train_hist     (train_hist),
      .train_br_valid (train_br_valid),
      .train_br_taken (train_br_taken),
      .train_tage_meta(train_tage_meta),
      .train_meta     (train_sc_meta)
  );

  // Pick the final direction of each slot
  always_comb begin
    for (int unsigned slot = 0; slot < BR_SLOTS; slot++) begin
      if (!cfg_tage) s2_taken[slot] = s2_base_taken[slot];
      else if (cfg_sc && s2_confident[slot]) s2_taken[slot] = s2_sc_taken[slot];
      else s2_taken[slot] = s2_tage_meta[slot].tage_taken;
    end
  end

  always_ff @(posedge clk) begin
    s3_taken     <= s2_taken;
    s3_tage_meta <= s2_tage_meta;
    s3_sc_meta   <= s2_sc_meta;
  end

endmodule
