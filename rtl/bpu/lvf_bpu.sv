// Branch prediction unit

module lvf_bpu
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
  import lvf_ittage_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  lvf_pkg::vaddr_t      boot_pc,
    input  logic                 start,
    output logic                 init_done,
    input  lvf_pkg::cfg_enable_t cfg,
           lvf_bpu_ftq_if.bpu    ftq,
           lvf_bpu_update_if.bpu update
);

  // Array walk and lookup
  logic                                       init_valid;
  logic                     [ INIT_ROW_W-1:0] init_row;
  logic                                       s0_valid;
  vaddr_t                                     s0_pc;
  hist_state_t                                s0_hist;
  logic                                       s1_valid;
  vaddr_t                                     s1_pc;
  pc_bases_t                                  s1_bases;
  logic                                       s1_advance;
  logic                     [            1:0] s1_base_taken;
  folded_hist_t                               s1_folded_hist;
  logic                     [PATH_HIST_W-1:0] s1_path_hist;

  // FTB
  logic                                       ftb_s1_hit;
  logic                     [  FTB_WAY_W-1:0] ftb_s1_way;
  ftb_entry_t                                 ftb_s1_entry;
  logic                     [  FTB_SEQ_W-1:0] ftb_s1_stamp;
  logic                     [  FTB_BANKS-1:0] ftb_wbuf_full;
  logic                                       ftb_touch_valid;
  vaddr_t                                     ftb_touch_pc;
  logic                     [  FTB_WAY_W-1:0] ftb_touch_way;
  logic                                       ftb_train_valid;
  logic                                       ftb_train_hit;
  logic                     [  FTB_WAY_W-1:0] ftb_train_way;
  logic                                       ftb_train_entry_valid;
  ftb_payload_t                               ftb_train_payload;
  logic                     [  FTB_SEQ_W-1:0] ftb_train_stamp;

  // Training of every part
  logic                                       train_valid;
  vaddr_t                                     train_pc;

  // TAGE-SC
  logic                     [            1:0] tage_s3_taken;
  lvf_tage_pkg::tage_meta_t                   tage_s3_meta;
  lvf_tage_pkg::sc_meta_t                     sc_s3_meta;
  hist_state_t                                tage_train_hist;
  logic                     [            1:0] tage_train_br_valid;
  logic                     [            1:0] tage_train_br_taken;
  lvf_tage_pkg::tage_meta_t                   tage_train_meta;
  lvf_tage_pkg::sc_meta_t                     sc_train_meta;

  // ITTAGE
  ittage_provider_t                           ittage_s3_provider;
  logic                                       ittage_train_valid;
  folded_hist_t                               ittage_train_hist;
  logic                     [PATH_HIST_W-1:0] ittage_train_path;
  vaddr_t                                     ittage_train_target;
  logic                                       ittage_train_mispredict;
  logic                                       ittage_train_base_right;
  ittage_meta_t                               ittage_train_meta;

  lvf_bpu_core u_core (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .boot_pc                (boot_pc),
      .start                  (start),
      .init_done              (init_done),
      .cfg                    (cfg),
      .ftq                    (ftq),
      .update                 (update),
      .init_valid             (init_valid),
      .init_row               (init_row),
      .s0_valid               (s0_valid),
      .s0_pc                  (s0_pc),
      .s0_hist                (s0_hist),
      .s1_valid               (s1_valid),
      .s1_pc                  (s1_pc),
      .s1_bases               (s1_bases),
      .s1_advance             (s1_advance),
      .s1_base_taken          (s1_base_taken),
      .s1_folded_hist         (s1_folded_hist),
      .s1_path_hist           (s1_path_hist),
      .ftb_s1_hit             (ftb_s1_hit),
      .ftb_s1_way             (ftb_s1_way),
      .ftb_s1_entry           (ftb_s1_entry),
      .ftb_s1_stamp           (ftb_s1_stamp),
      .ftb_wbuf_full          (ftb_wbuf_full),
      .ftb_touch_valid        (ftb_touch_valid),
      .ftb_touch_pc           (ftb_touch_pc),
      .ftb_touch_way          (ftb_touch_way),
      .ftb_train_valid        (ftb_train_valid),
      .ftb_train_hit          (ftb_train_hit),
      .ftb_train_way          (ftb_train_way),
      .ftb_train_entry_valid  (ftb_train_entry_valid),
      .ftb_train_payload      (ftb_train_payload),
      .ftb_train_stamp        (ftb_train_stamp),
      .train_valid            (train_valid),
      .train_pc               (train_pc),
      .tage_s3_taken          (tage_s3_taken),
      .tage_s3_meta           (tage_s3_meta),
      .sc_s3_meta             (sc_s3_meta),
      .tage_train_hist        (tage_train_hist),
      .tage_train_br_valid    (tage_train_br_valid),
      .tage_train_br_taken    (tage_train_br_taken),
      .tage_train_meta        (tage_train_meta),
      .sc_train_meta          (sc_train_meta),
      .ittage_s3_provider     (ittage_s3_provider),
      .ittage_train_valid     (ittage_train_valid),
      .ittage_train_hist      (ittage_train_hist),
      .ittage_train_path      (ittage_train_path),
      .ittage_train_target    (ittage_train_target),
      .ittage_train_mispredict(ittage_train_mispredict),
      .ittage_train_base_right(ittage_train_base_right),
      .ittage_train_meta      (ittage_train_meta)
  );

  // FTB: read from s0, matched at s1, written through its buffers
  lvf_ftb u_ftb (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_valid       (init_valid),
      .init_row         (init_row),
      .rd_valid         (s0_valid),
      .rd_pc            (s0_pc),
      .s1_pc            (s1_pc),
      .s1_bases         (s1_bases),
      .s1_hit           (ftb_s1_hit),
      .s1_way           (ftb_s1_way),
      .s1_entry         (ftb_s1_entry),
      .s1_stamp         (ftb_s1_stamp),
      .touch_valid      (ftb_touch_valid),
      .touch_pc         (ftb_touch_pc),
      .touch_way        (ftb_touch_way),
      .train_valid      (ftb_train_valid),
      .train_pc         (train_pc),
      .train_hit        (ftb_train_hit),
      .train_way        (ftb_train_way),
      .train_entry_valid(ftb_train_entry_valid),
      .train_payload    (ftb_train_payload),
      .train_stamp      (ftb_train_stamp),
      .wbuf_full        (ftb_wbuf_full)
  );

  // TAGE-SC: looked up from s0, directions at s3, trained with every packet
  lvf_tage_sc u_tage_sc (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_valid     (init_valid),
      .init_row       (init_row),
      .cfg_tage       (cfg.tage),
      .cfg_sc         (cfg.sc),
      .s0_valid       (s0_valid),
      .s0_pc          (s0_pc),
      .s0_hist        (s0_hist),
      .s1_advance     (s1_advance),
      .s1_base_taken  (s1_base_taken),
      .s3_taken       (tage_s3_taken),
      .s3_tage_meta   (tage_s3_meta),
      .s3_sc_meta     (sc_s3_meta),
      .train_valid    (train_valid),
      .train_pc       (train_pc),
      .train_hist     (tage_train_hist),
      .train_br_valid (tage_train_br_valid),
      .train_br_taken (tage_train_br_taken),
      .train_tage_meta(tage_train_meta),
      .train_sc_meta  (sc_train_meta)
  );

  // ITTAGE: read at s1, provider at s3
  lvf_ittage u_ittage (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_valid      (init_valid),
      .init_row        (init_row),
      .s1_valid        (s1_valid),
      .s1_pc           (s1_pc),
      .s1_hist         (s1_folded_hist),
      .s1_path         (s1_path_hist),
      .s3_provider     (ittage_s3_provider),
      .train_valid     (ittage_train_valid),
      .train_pc        (train_pc),
      .train_hist      (ittage_train_hist),
      .train_path      (ittage_train_path),
      .train_target    (ittage_train_target),
      .train_mispredict(ittage_train_mispredict),
      .train_base_right(ittage_train_base_right),
      .train_meta      (ittage_train_meta)
  );

  // The FTQ keeps the meta at the widths of the predictor package
  localparam int unsigned TAGE_META_BITS = $bits(lvf_tage_pkg::tage_meta_t);
  localparam int unsigned SC_META_BITS = $bits(lvf_tage_pkg::sc_meta_t);

  if (TAGE_META_BITS != TAGE_META_W || SC_META_BITS != SC_META_W) begin : g_meta_check
    $error("lvf_bpu: TAGE or SC meta width does not match lvf_bpu_pkg");
  end

endmodule
