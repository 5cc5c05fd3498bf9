// Micro-op line state in flops

module lvf_uop_state
  import lvf_pkg::*;
  import lvf_uop_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Invalidation, registered from the back-end redirect
    input logic  clear_all,
    input logic  clear_asid,
    input asid_t clear_asid_value,

    // Lookup read in U1, by a one-hot set per way
    input  logic  [UOP_WAYS-1:0][UOP_SETS-1:0] read_set,
    output logic  [UOP_WAYS-1:0]               read_valid,
    output logic  [UOP_WAYS-1:0]               read_global,
    output asid_t [UOP_WAYS-1:0]               read_asid,

    // Valid bits of the set that U3 decides
    input  logic [UOP_WAYS-1:0][UOP_SETS-1:0] decide_set,
    output logic [UOP_WAYS-1:0]               decide_valid,

    // Fill choice: the state of the set
    input  logic     [  UOP_WAYS-1:0][UOP_SETS-1:0] choose_set,
    output logic     [  UOP_WAYS-1:0]               choose_valid,
    output uop_key_t [  UOP_WAYS-1:0]               choose_key,
    output logic     [UOP_PLRU_W-1:0]               choose_plru,

    // Replacement state of the set of a registered hit
    input  logic [  UOP_SETS-1:0] touch_set,
    output logic [UOP_PLRU_W-1:0] touch_plru,

    // Registered updates: a fill write, a parity drop and the touches of a hit
    input logic     [ UOP_LINES-1:0] write_line,
    input logic     [ UOP_LINES-1:0] stray_line,
    input logic                      write_global,
    input asid_t                     write_asid,
    input uop_key_t                  write_key,
    input logic     [ UOP_LINES-1:0] drop_line,
    input logic     [  UOP_SETS-1:0] hit_plru_write,
    input logic     [UOP_PLRU_W-1:0] hit_plru_value,
    input logic     [  UOP_SETS-1:0] fill_plru_write,
    input logic     [UOP_PLRU_W-1:0] fill_plru_value,

    // Checker view
    output logic [UOP_LINES-1:0] valid_lines
);

  logic     [UOP_LINES-1:0]                 valid_q;
  logic     [UOP_LINES-1:0]                 global_q;
  asid_t    [UOP_LINES-1:0]                 asid_q;
  uop_key_t [UOP_LINES-1:0]                 key_q;
  logic     [ UOP_SETS-1:0][UOP_PLRU_W-1:0] plru_q;

  assign valid_lines = valid_q;

  // Read by AND-OR with one-hot sets, so no set index fans out to every line
  always_comb begin
    read_valid   = '0;
    read_global  = '0;
    read_asid    = '0;
    decide_valid = '0;
    choose_valid = '0;
    choose_key   = '0;
    for (int w = 0; w < UOP_WAYS; w++) begin
      for (int s = 0; s < UOP_SETS; s++) begin
        read_valid[w] |= read_set[w][s] && valid_q[s*UOP_WAYS+w];
        read_global[w] |= read_set[w][s] && global_q[s*UOP_WAYS+w];
        read_asid[w] |= read_set[w][s] ? asid_q[s*UOP_WAYS+w] : '0;
        decide_valid[w] |= decide_set[w][s] && valid_q[s*UOP_WAYS+w];
        choose_valid[w] |= choose_set[w][s] && valid_q[s*UOP_WAYS+w];
        choose_key[w] |= choose_set[w][s] ? key_q[s*UOP_WAYS+w] : '0;
      end
    end
  end

  always_comb begin
    choose_plru = '0;
    touch_plru  = '0;
    for (int s = 0; s < UOP_SETS; s++) begin
      choose_plru |= choose_set[0][s] ? plru_q[s] : '0;
      touch_plru |= touch_set[s] ? plru_q[s] : '0;
    end
  end

  // Replacement state, the fill's touch over a hit's in the same set
  always_ff @(posedge clk) begin
    for (int s = 0; s < UOP_SETS; s++) begin
      if (!rst_n) begin
        plru_q[s] <= '0;
      end else if (fill_plru_write[s]) begin
        plru_q[s] <= fill_plru_value;
      end else if (hit_plru_write[s]) begin
        plru_q[s] <= hit_plru_value;
      end
    end
  end

  // Valid bits: a clear by redirect first, then a fill over a parity drop
  always_ff @(posedge clk) begin
    for (int i = 0; i < UOP_LINES; i++) begin
      if (!rst_n || clear_all) begin
        valid_q[i] <= 1'b0;
      end else if (clear_asid && !global_q[i] && asid_q[i] == clear_asid_value) begin
        valid_q[i] <= 1'b0;
      end else if (write_line[i]) begin
        valid_q[i] <= 1'b1;
      end else if (stray_line[i] || drop_line[i]) begin
        valid_q[i] <= 1'b0;
      end
    end
  end

  // Line context, rewritten by each fill
  always_ff @(posedge clk) begin
    for (int i = 0; i < UOP_LINES; i++) begin
      if (!rst_n) begin
        global_q[i] <= 1'b0;
        asid_q[i]   <= '0;
        key_q[i]    <= '0;
      end else if (write_line[i]) begin
        global_q[i] <= write_global;
        asid_q[i]   <= write_asid;
        key_q[i]    <= write_key;
      end
    end
  end

endmodule
