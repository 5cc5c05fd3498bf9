// FTQ cover points

module lvf_cover_ftq (
    input logic clk,
    input logic rst_n,
    input logic be_fire,
    input logic ifu_redirect_want,
    input logic ifu_redirect_fire,
    input logic s3_override_want,
    input logic s3_override_fire,
    input logic s2_override_want,
    input logic s2_override_fire
);

  default clocking @(posedge clk);
  endclocking

  // Each source winning alone
  redirect_backend :
  cover property (be_fire);
  redirect_ifu :
  cover property (ifu_redirect_fire);
  override_s3 :
  cover property (s3_override_fire);
  override_s2 :
  cover property (s2_override_fire);

  // Each pair of sources asking in one cycle
  pair_backend_ifu :
  cover property (rst_n && be_fire && ifu_redirect_want);
  pair_backend_s3 :
  cover property (rst_n && be_fire && s3_override_want);
  pair_backend_s2 :
  cover property (rst_n && be_fire && s2_override_want);
  pair_ifu_s3 :
  cover property (rst_n && ifu_redirect_want && s3_override_want);
  pair_ifu_s2 :
  cover property (rst_n && ifu_redirect_want && s2_override_want);
  pair_s3_s2 :
  cover property (rst_n && s3_override_want && s2_override_want);

endmodule
