// BPU cover points

module lvf_cover_bpu (
    input logic clk,
    input logic s2_override,
    input logic s2_return,
    input logic s2_taken,
    input logic s2_was_taken,
    input logic s3_override,
    input logic s3_return,
    input logic s3_indirect,
    input logic s3_taken,
    input logic s3_was_taken
);

  default clocking @(posedge clk);
  endclocking

  // s2 overrides of the s1 prediction
  s2_override_ftb :
  cover property (s2_override && !s2_return);
  s2_override_return :
  cover property (s2_override && s2_return);
  s2_override_to_taken :
  cover property (s2_override && s2_taken && !s2_was_taken);
  s2_override_to_not_taken :
  cover property (s2_override && !s2_taken && s2_was_taken);

  // s3 overrides of the s2 prediction
  s3_override_direction :
  cover property (s3_override && !s3_return && !s3_indirect);
  s3_override_return :
  cover property (s3_override && s3_return);
  s3_override_ittage :
  cover property (s3_override && s3_indirect);
  s3_override_to_taken :
  cover property (s3_override && s3_taken && !s3_was_taken);
  s3_override_to_not_taken :
  cover property (s3_override && !s3_taken && s3_was_taken);

endmodule
