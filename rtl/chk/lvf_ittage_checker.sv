// ITTAGE checker

module lvf_ittage_checker
  import lvf_ittage_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 init_valid,
    input logic                                 train_valid,
    input logic             [ITTAGE_TABLES-1:0] train_update,
    input logic             [ITTAGE_TABLES-1:0] train_alloc,
    input logic             [ITTAGE_TABLES-1:0] train_above,
    input logic                                 s3_valid,
    input ittage_provider_t                     s3_provider
);

  // Check that training waits for the clear walk
  a_train_after_init :
  assert property (@(posedge clk) rst_n && train_valid |-> !init_valid)
  else $error("lvf_ittage: training during the clear walk");

  // Check that each table takes at most one write, and allocation goes above the provider
  a_alloc_one :
  assert property (@(posedge clk) rst_n |-> $onehot0(train_alloc))
  else $error("lvf_ittage: allocation in two tables");

  a_alloc_not_provider :
  assert property (@(posedge clk) rst_n |-> (train_alloc & train_update) == '0)
  else $error("lvf_ittage: allocation over the provider");

  a_alloc_above :
  assert property (@(posedge clk) rst_n |-> (train_alloc & ~train_above) == '0)
  else $error("lvf_ittage: allocation at or below the provider");

  // Check that a block at s3 never sees an entry that the walk left unwritten
  a_provider_known :
  assert property (@(posedge clk) rst_n && s3_valid |-> !$isunknown(s3_provider))
  else $error("lvf_ittage: unknown provider at s3");

endmodule
