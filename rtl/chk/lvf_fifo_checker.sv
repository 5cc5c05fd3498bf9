// FIFO checker

module lvf_fifo_checker #(
    parameter int unsigned DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push,
    input logic                       full,
    input logic                       pop,
    input logic                       empty,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  // The reset is synchronous, so each property takes the reset as sampled at
  // the edge. A disable iff would see the reset already released in the
  // cycle that it ends.

  // Check the handshake
  a_no_push_when_full :
  assert property (@(posedge clk) rst_n && push && full |-> pop)
  else $error("lvf_fifo: push while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk) rst_n |-> !(pop && empty))
  else $error("lvf_fifo: pop while empty");

  a_controls_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown({push, pop}))
  else $error("lvf_fifo: push or pop unknown");

  // Check the count and the flags
  if (2 ** CountWidth != DEPTH + 1) begin : gen_count_range
    a_count_in_range :
    assert property (@(posedge clk) rst_n |-> count <= CountWidth'(DEPTH))
    else $error("lvf_fifo: count past depth");
  end

  a_full_flag :
  assert property (@(posedge clk) rst_n |-> full == (count == CountWidth'(DEPTH)))
  else $error("lvf_fifo: full flag disagrees with count");

  a_empty_flag :
  assert property (@(posedge clk) rst_n |-> empty == (count == '0))
  else $error("lvf_fifo: empty flag disagrees with count");

  // Check each step of the count
  logic [CountWidth-1:0] count_next;
  assign count_next = count + CountWidth'(push && (!full || pop)) - CountWidth'(pop && !empty);

  a_count_step :
  assert property (@(posedge clk) rst_n ##1 rst_n |-> count == $past(count_next))
  else $error("lvf_fifo: count stepped wrongly");

  a_empty_after_reset :
  assert property (@(posedge clk) !rst_n ##1 rst_n |-> empty)
  else $error("lvf_fifo: not empty after reset");

endmodule
