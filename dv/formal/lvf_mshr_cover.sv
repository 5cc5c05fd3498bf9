// MSHR proof covers

module lvf_mshr_cover
  import lvf_pkg::*;
  import lvf_mem_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input mshr_state_e [MSHRS-1:0]         state,
    input logic        [MSHRS-1:0]         drop,
    input logic        [MSHRS-1:0]         beat_hit,
    input logic        [  LINES:0][MSHRS-1:0] alloc,
    input logic        [MSHRS-1:0]         done
);

  logic [      2:0] busy_count;
  logic [MSHRS-1:0] filling;

  always_comb begin
    busy_count = '0;
    for (int m = 0; m < MSHRS; m++) begin
      busy_count = busy_count + 3'(state[m] != MSHR_IDLE);
      filling[m] = state[m] == MSHR_FILL;
    end
  end

  // Every MSHR in use, a fill beside a beat for another MSHR, a beat for a
  // dropped MSHR, and a prefetch taken beside a demand miss
  reach_all_busy :
  cover property (@(posedge clk) rst_n && busy_count == 3'(MSHRS));
  reach_fill_beside_beat :
  cover property (@(posedge clk) rst_n && filling != '0 && (beat_hit & ~filling) != '0);
  reach_dropped_beat :
  cover property (@(posedge clk) rst_n && (beat_hit & drop) != '0 && done != '0);
  reach_prefetch_beside_demand :
  cover property (@(posedge clk) rst_n && alloc[LINES] != '0 && alloc[0] != '0);

endmodule
