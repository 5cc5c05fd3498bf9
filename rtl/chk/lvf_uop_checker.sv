// Micro-op cache checker

module lvf_uop_checker
  import lvf_pkg::*;
  import lvf_uop_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,

    // Redirect and lookup
    input logic                                       redirect_valid,
    input logic                                       fence_i,
    input logic                                       sfence_valid,
    input logic                                       sfence_asid_valid,
    input asid_t                                      sfence_asid,
    input logic                                       u1_valid,
    input logic     [UOP_WAYS-1:0]                    u1_written,
    input logic                                       u1_take,
    input vaddr_t                                     u1_vaddr,
    input uop_set_t                                   tag_read_set,
    input logic                                       write_valid,
    input uop_set_t                                   write_set,
    input uop_way_t                                   write_way,
    input logic     [         1:0][1:0][UOP_WAYS-1:0] match,
    input logic                                       u1_found,
    input logic                                       u1_two_lines,
    input uop_way_t                                   u1_way0,
    input uop_way_t                                   u1_way1,

    // Line state
    input logic     [UOP_LINES-1:0] valid_lines,
    input logic     [UOP_LINES-1:0] global_lines,
    input asid_t    [UOP_LINES-1:0] asid_lines,
    input uop_key_t [UOP_LINES-1:0] key_lines,

    // Fill choice and the stray invalidation of the write in flight
    input logic                     fill_choose,
    input logic     [ UOP_SETS-1:0] fill_set_hot,
    input uop_way_t                 fill_way,
    input logic     [ UOP_WAYS-1:0] fill_key_match,
    input logic     [UOP_LINES-1:0] stray_lines,

    // Decisions and events
    input logic        u3_valid,
    input logic        u3_found,
    input logic        u3_decide,
    input logic        u3_hit,
    input uop_events_t events
);

  // At most one way matches each line and skip form
  logic [1:0][1:0] one_match;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      for (int s = 0; s < 2; s++) begin
        one_match[l][s] = $onehot0(match[l][s]);
      end
    end
  end

  // Ways written since the tag read are left out, so every line matches at most once
  a_uop_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) u1_valid |-> &one_match);

  // A found block never reads a way that a fill wrote after its tag read
  a_uop_written_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
    u1_valid && u1_found |-> !u1_written[u1_way0] && !(u1_two_lines && u1_written[u1_way1]));

  // Record the ways written in or after the tag read of the lookup in U1, so that the
  // design's own record is checked both ways: no stale way is used, no other way is left out
  logic [UOP_WAYS-1:0] written_since_read;

  always_ff @(posedge clk) begin
    if (u1_take) begin
      written_since_read <= (write_valid && write_set == tag_read_set) ? UOP_WAYS'(1) << write_way : '0;
    end else if (write_valid && write_set == uop_set(u1_vaddr)) begin
      written_since_read <= written_since_read | (UOP_WAYS'(1) << write_way);
    end
  end

  a_uop_written_exact :
  assert property (@(posedge clk) disable iff (!rst_n) u1_valid |-> u1_written == written_since_read);

  // Fills keep the keys of the valid ways of a set distinct
  logic [UOP_SETS-1:0] keys_unique;

  always_comb begin
    for (int set = 0; set < UOP_SETS; set++) begin
      keys_unique[set] = 1'b1;
      for (int a = 0; a < UOP_WAYS; a++) begin
        for (int b = a + 1; b < UOP_WAYS; b++) begin
          if (valid_lines[set*UOP_WAYS+a] && valid_lines[set*UOP_WAYS+b] &&
              key_lines[set*UOP_WAYS+a] == key_lines[set*UOP_WAYS+b]) begin
            keys_unique[set] = 1'b0;
          end
        end
      end
    end
  end

  a_uop_fill_key_unique :
  assert property (@(posedge clk) disable iff (!rst_n) &keys_unique);

  // A fill finds its key in one way at most. It never takes by its key a way that the write
  // in flight invalidates, which would leave the key valid in the written way as well.
  logic [UOP_WAYS-1:0] stray_in_set;

  always_comb begin
    stray_in_set = '0;
    for (int w = 0; w < UOP_WAYS; w++) begin
      for (int set = 0; set < UOP_SETS; set++) begin
        stray_in_set[w] |= fill_set_hot[set] && stray_lines[set*UOP_WAYS+w];
      end
    end
  end

  a_uop_fill_key_once :
  assert property (@(posedge clk) disable iff (!rst_n) fill_choose |-> $onehot0(fill_key_match));

  a_uop_fill_not_stray :
  assert property (@(posedge clk) disable iff (!rst_n) fill_choose && stray_in_set[fill_way] |-> !fill_key_match[fill_way]);

  // Events
  a_uop_events :
  assert property (@(posedge clk) disable iff (!rst_n)
    (events.hit |-> events.lookup && u3_found) and
    (!enable |-> !events.lookup && !events.hit));

  a_uop_hit_decides :
  assert property (@(posedge clk) disable iff (!rst_n) u3_hit && u3_valid |-> u3_decide);

  logic decide_q;

  always_ff @(posedge clk) begin
    decide_q <= rst_n && u3_valid && u3_decide;
  end

  a_uop_parity_after_decision :
  assert property (@(posedge clk) disable iff (!rst_n) events.parity_error |-> decide_q);

  // Invalidations are complete in the next cycle
  asid_t                 sfence_asid_q;
  logic  [UOP_LINES-1:0] asid_left;

  asid_t                 sfence_asid_r;

  always_ff @(posedge clk) begin
    sfence_asid_r <= sfence_asid;
    sfence_asid_q <= sfence_asid_r;
  end

  always_comb begin
    for (int i = 0; i < UOP_LINES; i++) begin
      asid_left[i] = valid_lines[i] && !global_lines[i] && asid_lines[i] == sfence_asid_q;
    end
  end

  // The clear is registered, so the flops show it two cycles after the redirect, and U1
  // masks it in the cycle between
  a_uop_no_hit_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    (redirect_valid && fence_i |=> ##1 valid_lines == '0) and
    (redirect_valid && sfence_valid && !sfence_asid_valid |=> ##1 valid_lines == '0) and
    (redirect_valid && sfence_valid && sfence_asid_valid |=> ##1 asid_left == '0));

endmodule
