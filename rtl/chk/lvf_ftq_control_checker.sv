// FTQ live slot checker

module lvf_ftq_control_checker
  import lvf_pkg::*;
#(
    parameter int unsigned ENTRIES = 64
) (
    input logic               clk,
    input logic               rst_n,
    input ftq_ptr_t           commit_ptr,
    input ftq_ptr_t           bpu_ptr,
    input logic [ENTRIES-1:0] slot_live
);

  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned POS_W = IDX_W + 1;

  typedef logic [POS_W-1:0] pos_t;

  // Decode [commit_ptr, bpu_ptr) from the pointers
  pos_t               live_count;
  logic [ENTRIES-1:0] live_decoded;

  assign live_count = {bpu_ptr.wrap, bpu_ptr.idx[IDX_W-1:0]} -
      {commit_ptr.wrap, commit_ptr.idx[IDX_W-1:0]};

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      logic [IDX_W-1:0] distance;
      distance = IDX_W'(e) - commit_ptr.idx[IDX_W-1:0];
      live_decoded[e] = pos_t'(distance) < live_count;
    end
  end

  logic live_ok;

  assign live_ok = slot_live == live_decoded;

`ifdef LVF_FORMAL

  assert property (@(posedge clk) !rst_n || live_ok);

`else

  // Live slot flops agree with the pointers
  live_slots_match :
  assert property (@(posedge clk) disable iff (!rst_n) live_ok)
  else $error("FTQ live slot flops differ from [commit_ptr, bpu_ptr)");

`endif

endmodule
