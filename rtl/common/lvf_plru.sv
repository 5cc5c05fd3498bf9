// Tree pseudo-LRU

module lvf_plru #(
    parameter int unsigned WAYS = 4
) (
    input  logic [(2**$clog2(WAYS))-2:0] state,
    input  logic                         touch_valid,
    input  logic [     $clog2(WAYS)-1:0] touch_way,
    output logic [(2**$clog2(WAYS))-2:0] next_state,
    output logic [     $clog2(WAYS)-1:0] victim
);

  // The tree is padded to a power of two. Node n (from 1) has children 2n and
  // 2n+1 and keeps state bit n-1, which points to the side of the next victim
  // (1 for the right). A subtree that holds only padded ways is never chosen.
  localparam int unsigned Levels = $clog2(WAYS);
  localparam int unsigned Leaves = 2 ** Levels;
  localparam int unsigned Nodes = Leaves - 1;

  if (WAYS < 2) begin : gen_ways_check
    $error("lvf_plru: WAYS must be at least 2");
  end

  // Mark the nodes whose right subtree holds a real way
  function automatic logic [Nodes-1:0] right_usable();
    logic [Nodes-1:0] usable;
    for (int unsigned node = 1; node <= Nodes; node++) begin
      int unsigned level;
      int unsigned first_leaf;
      level = $clog2(node + 1) - 1;
      first_leaf = ((2 * node + 1) << (Levels - 1 - level)) - Leaves;
      usable[node-1] = (first_leaf < WAYS);
    end
    return usable;
  endfunction

  // Mark the nodes that lie above at least one real way
  function automatic logic [Nodes-1:0] node_used();
    logic [Nodes-1:0] used;
    for (int unsigned node = 1; node <= Nodes; node++) begin
      int unsigned level;
      int unsigned first_leaf;
      level = $clog2(node + 1) - 1;
      first_leaf = (node << (Levels - level)) - Leaves;
      used[node-1] = (first_leaf < WAYS);
    end
    return used;
  endfunction

  localparam logic [Nodes-1:0] RightUsable = right_usable();
  localparam logic [Nodes-1:0] NodeUsed = node_used();

  // Walk from the root to the victim
  always_comb begin
    logic [Levels:0] node;
    node = 1;
    for (int unsigned level = 0; level < Levels; level++) begin
      node = {node[Levels-1:0], state[node-1] && RightUsable[node-1]};
    end
    victim = node[Levels-1:0];
  end

  // Point every node on the touched way's path away from it
  always_comb begin
    logic [Levels-1:0] node;
    node = '0;
    next_state = state & NodeUsed;
    if (touch_valid) begin
      for (int unsigned level = 0; level < Levels; level++) begin
        node = Levels'(({1'b1, touch_way}) >> (Levels - level));
        next_state[node-1] = !touch_way[Levels-1-level];
      end
    end
  end

endmodule
