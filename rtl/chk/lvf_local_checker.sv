// Local history checker

module lvf_local_checker
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               s2_block,
    input logic                                               s3_override,
    input logic                                               restart_valid,
    input logic                                               pending,
    input logic                                               restored,
    input logic        [LOCAL_ENTRIES-1:0]                    valid,
    input logic        [LOCAL_ENTRIES-1:0][  LOCAL_TAG_W-1:0] tags,
    input logic        [              1:0][LOCAL_ENTRIES-1:0] s2_match,
    input local_ptrs_t                                        spec_ptr,
    input local_ptrs_t                                        commit_ptr,
    input logic        [LOCAL_ENTRIES-1:0][  LOCAL_BUF_W-1:0] buffer,
    input logic        [LOCAL_ENTRIES-1:0][    LOCAL_LEN-1:0] recent
);

  // Outcomes a block can leave in flight beyond the stall threshold
  localparam int unsigned IN_FLIGHT_MAX = LOCAL_STALL + 3;

  // A restore reads 16 bits back, so 48 of the 64 can be in flight
  if (IN_FLIGHT_MAX > LOCAL_BUF_W - LOCAL_LEN) begin : g_budget
    $error("lvf_local_checker: the stall threshold leaves too few buffer bits");
  end

  // Check that a restart meets no block in s2 or s3
  a_restart_alone :
  assert property (@(posedge clk) rst_n && restart_valid |-> !s2_block && !s3_override)
  else $error("lvf_local: restart beside a block in s2 or an s3 override");

  // Check that a restart's late bits meet no block in s2 or s3 either
  a_pending_alone :
  assert property (@(posedge clk) rst_n && pending |-> !s2_block && !s3_override)
  else $error("lvf_local: restart bits beside a block in s2 or an s3 override");

  // Check that the cycle after a restart, when the youngest outcomes are
  // stale, has no block in s2 or s3
  a_restored_alone :
  assert property (@(posedge clk) rst_n && restored |-> !s2_block && !s3_override)
  else $error("lvf_local: block in s2 or an s3 override right after a restart");

  // Check that no two entries hold one tag
  for (genvar e = 0; e < LOCAL_ENTRIES; e++) begin : g_entry
    for (genvar f = e + 1; f < LOCAL_ENTRIES; f++) begin : g_other
      a_tag_unique :
      assert property (@(posedge clk) rst_n |-> !(valid[e] && valid[f] && tags[e] == tags[f]))
      else $error("lvf_local: entries %0d and %0d hold the same tag", e, f);
    end

    // Check that a restore can never reach a bit a younger block wrote
    a_in_flight :
    assert property (@(posedge clk) rst_n |->
        LOCAL_PTR_W'(spec_ptr[e] - commit_ptr[e]) <= LOCAL_PTR_W'(IN_FLIGHT_MAX))
    else $error("lvf_local: entry %0d has more than %0d outcomes in flight", e, IN_FLIGHT_MAX);

    // Read the 16 buffer bits below the pointer
    logic [LOCAL_LEN-1:0] rotated;
    always_comb begin
      for (int unsigned i = 0; i < LOCAL_LEN; i++) begin
        rotated[i] = buffer[e][LOCAL_PTR_W'(spec_ptr[e]-LOCAL_PTR_W'(i+1))];
      end
    end

    // Check that the youngest outcomes equal the buffer read at the pointer
    a_recent_equal :
    assert property (@(posedge clk) rst_n && !restored |-> recent[e] == rotated)
    else
      $error("lvf_local: entry %0d holds %h, buffer %h", e, $sampled(recent[e]), $sampled(rotated));
  end

  // Check that each slot matches at most one entry
  for (genvar k = 0; k < 2; k++) begin : g_slot
    a_match_one :
    assert property (@(posedge clk) rst_n |-> $onehot0(s2_match[k]))
    else $error("lvf_local: slot %0d matches several entries", k);
  end

endmodule
