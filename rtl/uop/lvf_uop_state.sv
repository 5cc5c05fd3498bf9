// Micro-op line state in flops

module lvf_uop_state
  import lvf_pkg::*;
  import lvf_uop_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Invalidation by back-end redirects
    input logic  clear_all,
    input logic  clear_asid,
    input asid_t clear_asid_value,

    // Lookup read in U1
    input  uop_set_t                      read_set,
    output logic     [UOP_WAYS-1:0]       read_valid,
    output logic     [UOP_WAYS-1:0]       read_global,
    output asid_t    [UOP_WAYS-1:0]       read_asid,

    // Decision in U3: touch the lines of a hit, drop lines with parity errors
    input  logic                 hit_valid,
    input  uop_set_t             hit_set,
    input  uop_way_t             hit_way0,
    input  logic                 hit_two_lines,
    input  uop_way_t             hit_way1,
    input  uop_set_t             drop_set,
    input  logic [UOP_WAYS-1:0]  drop_ways,
    output logic                 drop_found,

    // Fill of one line
    input  logic     fill_write,
    input  uop_set_t fill_set,
    input  uop_key_t fill_key,
    input  logic     fill_global,
    input  asid_t    fill_asid,
    input  logic     fill_bank_valid,
    input  logic     fill_bank,
    output uop_way_t fill_way,

    // Checker view
    output logic [UOP_LINES-1:0] valid_lines
);

  logic     [UOP_LINES-1:0]              valid_q;
  logic     [UOP_LINES-1:0]              global_q;
  asid_t    [UOP_LINES-1:0]              asid_q;
  uop_key_t [UOP_LINES-1:0]              key_q;
  logic     [ UOP_SETS-1:0][UOP_PLRU_W-1:0] plru_q;

  function automatic int unsigned line_index(uop_set_t set, uop_way_t way);
    return int'({set, way});
  endfunction

  function automatic uop_way_t first_one(logic [UOP_WAYS-1:0] bits);
    uop_way_t way;
    way = '0;
    for (int w = UOP_WAYS - 1; w >= 0; w--) begin
      if (bits[w]) way = UOP_WAY_W'(w);
    end
    return way;
  endfunction

  assign valid_lines = valid_q;

  // Read the ways of the looked-up set
  always_comb begin
    for (int w = 0; w < UOP_WAYS; w++) begin
      read_valid[w]  = valid_q[line_index(read_set, UOP_WAY_W'(w))];
      read_global[w] = global_q[line_index(read_set, UOP_WAY_W'(w))];
      read_asid[w]   = asid_q[line_index(read_set, UOP_WAY_W'(w))];
    end
  end

  // Report whether a parity drop still finds a valid line
  always_comb begin
    drop_found = 1'b0;
    for (int w = 0; w < UOP_WAYS; w++) begin
      drop_found = drop_found || (drop_ways[w] && valid_q[line_index(drop_set, UOP_WAY_W'(w))]);
    end
  end

  // Choose the fill way: the line with the same key, else an invalid way, else the victim.
  // Line 1 of a block must go to the bank that line 0 is not in, so a copy of it in the
  // wrong bank is dropped by the same write.
  logic [UOP_WAYS-1:0]   fill_match;
  logic [UOP_WAYS-1:0]   fill_free;
  logic [UOP_WAYS-1:0]   fill_allowed;
  logic [UOP_WAYS-1:0]   fill_stray;
  uop_way_t              plru_victim;
  uop_way_t              bank_victim;
  logic [UOP_PLRU_W-1:0] fill_plru_next;
  logic [UOP_PLRU_W-1:0] fill_base;

  always_comb begin
    for (int w = 0; w < UOP_WAYS; w++) begin
      fill_allowed[w] = !fill_bank_valid || w[UOP_WAY_W-1] == fill_bank;
      fill_match[w] = valid_q[line_index(fill_set, UOP_WAY_W'(w))] &&
          key_q[line_index(fill_set, UOP_WAY_W'(w))] == fill_key;
      fill_free[w]  = !valid_q[line_index(fill_set, UOP_WAY_W'(w))];
    end
    fill_stray = fill_match & ~fill_allowed;
  end

  // Walk the pseudo-LRU tree from the root of the bank's half
  always_comb begin
    logic sub;
    sub = fill_base[1+int'(fill_bank)];
    bank_victim = {fill_bank, sub, fill_base[3+2*int'(fill_bank)+int'(sub)]};
  end

  always_comb begin
    if ((fill_match & fill_allowed) != '0) begin
      fill_way = first_one(fill_match & fill_allowed);
    end else if ((fill_free & fill_allowed) != '0) begin
      fill_way = first_one(fill_free & fill_allowed);
    end else if (fill_bank_valid) begin
      fill_way = bank_victim;
    end else begin
      fill_way = plru_victim;
    end
  end

  // Touch the ways of a hit, then the fill way when it lands in the same set
  logic [UOP_PLRU_W-1:0] hit_state;
  logic [UOP_PLRU_W-1:0] hit_next0;
  logic [UOP_PLRU_W-1:0] hit_next1;
  logic [UOP_PLRU_W-1:0] fill_state;
  uop_way_t              unused_victim0;
  uop_way_t              unused_victim1;

  assign hit_state = plru_q[hit_set];

  lvf_plru #(
      .WAYS(UOP_WAYS)
  ) u_plru_hit0 (
      .state      (hit_state),
      .touch_valid(hit_valid),
      .touch_way  (hit_way0),
      .next_state (hit_next0),
      .victim     (unused_victim0)
  );

  lvf_plru #(
      .WAYS(UOP_WAYS)
  ) u_plru_hit1 (
      .state      (hit_next0),
      .touch_valid(hit_valid && hit_two_lines),
      .touch_way  (hit_way1),
      .next_state (hit_next1),
      .victim     (unused_victim1)
  );

  assign fill_state = (hit_valid && hit_set == fill_set) ? hit_next1 : plru_q[fill_set];
  assign fill_base  = plru_q[fill_set];

  lvf_plru #(
      .WAYS(UOP_WAYS)
  ) u_plru_fill (
      .state      (fill_state),
      .touch_valid(1'b1),
      .touch_way  (fill_way),
      .next_state (fill_plru_next),
      .victim     (plru_victim)
  );

  // Replacement state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plru_q <= '0;
    end else begin
      if (hit_valid) plru_q[hit_set] <= hit_next1;
      if (fill_write) plru_q[fill_set] <= fill_plru_next;
    end
  end

  // Valid bits: a clear by redirect first, then a fill over a parity drop
  always_ff @(posedge clk) begin
    for (int i = 0; i < UOP_LINES; i++) begin
      uop_set_t set;
      uop_way_t way;
      {set, way} = UOP_ROW_W'(i);
      if (!rst_n || clear_all) begin
        valid_q[i] <= 1'b0;
      end else if (clear_asid && !global_q[i] && asid_q[i] == clear_asid_value) begin
        valid_q[i] <= 1'b0;
      end else if (fill_write && fill_set == set && fill_way == way) begin
        valid_q[i] <= 1'b1;
      end else if (fill_write && fill_set == set && fill_stray[way]) begin
        valid_q[i] <= 1'b0;
      end else if (drop_set == set && drop_ways[way]) begin
        valid_q[i] <= 1'b0;
      end
    end
  end

  // Line context, rewritten by each fill
  always_ff @(posedge clk) begin
    for (int i = 0; i < UOP_LINES; i++) begin
      uop_set_t set;
      uop_way_t way;
      {set, way} = UOP_ROW_W'(i);
      if (!rst_n) begin
        global_q[i] <= 1'b0;
        asid_q[i]   <= '0;
        key_q[i]    <= '0;
      end else if (fill_write && fill_set == set && fill_way == way) begin
        global_q[i] <= fill_global;
        asid_q[i]   <= fill_asid;
        key_q[i]    <= fill_key;
      end
    end
  end

endmodule
