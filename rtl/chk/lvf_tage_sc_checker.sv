// TAGE-SC checker

module lvf_tage_sc_checker
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
  import lvf_tage_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          init_valid,
    input logic                          s0_valid,
    input logic                          s1_advance,
    input logic                          train_valid,
    input logic        [   BR_SLOTS-1:0] s3_taken,
    input tage_meta_t                    s2_tage_meta,
    input logic        [TAGE_TABLES-1:0] tage_write_valid,
    input logic        [  SC_TABLES-1:0] sc_write_valid,
    input logic        [   U_RECENT-1:0] recent_match    [TAGE_TABLES],
    input logic signed [    SC_TC_W-1:0] tc
);

  // The reset is synchronous, so each property takes the reset as sampled at
  // the edge rather than through a disable iff.

  // Check that nothing is looked up or trained during the walk
  a_no_lookup_in_walk :
  assert property (@(posedge clk) rst_n && init_valid |-> !s0_valid)
  else $error("lvf_tage_sc: lookup during the array walk");

  a_no_train_in_walk :
  assert property (@(posedge clk) rst_n && init_valid |-> !train_valid)
  else $error("lvf_tage_sc: training during the array walk");

  // Check that every table write comes from the packet of the previous cycle
  a_tage_write_trained :
  assert property (@(posedge clk) rst_n && $past(
      rst_n
  ) && tage_write_valid != '0 |-> $past(
      train_valid
  ))
  else $error("lvf_tage_sc: tagged table write without a packet in the previous cycle");

  a_sc_write_trained :
  assert property (@(posedge clk) rst_n && $past(
      rst_n
  ) && sc_write_valid != '0 |-> $past(
      train_valid
  ))
  else $error("lvf_tage_sc: SC table write without a packet in the previous cycle");

  // Check the provider fields of a lookup without a hit
  for (genvar slot = 0; slot < BR_SLOTS; slot++) begin : g_slot
    a_no_hit_meta :
    assert property (@(posedge clk) rst_n && !s2_tage_meta[slot].hit |->
        s2_tage_meta[slot].provider == '0 && s2_tage_meta[slot].ctr == '0)
    else $error("lvf_tage_sc: slot %0d meta names a provider without a hit", slot);
  end

  // Check that no recent list holds a row twice
  for (genvar t = 0; t < TAGE_TABLES; t++) begin : g_recent
    a_recent_unique :
    assert property (@(posedge clk) rst_n && train_valid |-> $onehot0(recent_match[t]))
    else $error("lvf_tage_sc: recent list of table %0d holds a row twice", t);
  end

  // Check that the threshold counter stays inside its limits
  a_tc_range :
  assert property (@(posedge clk) rst_n |-> tc < SC_TC_W'(SC_TC_LIMIT) && tc > -SC_TC_W'(SC_TC_LIMIT))
  else $error("lvf_tage_sc: threshold counter %0d out of range", tc);

  // Check that a looked-up block gets known directions at s3
  a_s3_known :
  assert property (@(posedge clk) rst_n && s1_advance ##2 rst_n |-> !$isunknown(s3_taken))
  else $error("lvf_tage_sc: unknown s3 direction");

endmodule
