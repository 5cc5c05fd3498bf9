// Top-level cover points

module lvf_cover_top (
    input logic clk,
    input logic rst_n,

    // Redirect into a full queue
    input logic be_redirect,
    input logic queue_full,
    input logic dlv_ready,

    // Traffic in flight
    input logic fills_busy,
    input logic walks_busy,
    input logic prefetch_busy,
    input logic queue_busy,
    input logic ibuf_busy
);

  default clocking @(posedge clk);
  endclocking

  // Redirect into a full FTQ while the back end takes no ops. The FTQ is full
  // at 63 entries, because the last one is the reserve entry.
  full_queue_stalled_redirect :
  cover property (rst_n && be_redirect && queue_full && !dlv_ready);

  // Reset entered with each kind of traffic in flight. The state is sampled
  // at the first edge with rst_n low, before the reset clears it.
  logic was_running;

  always_ff @(posedge clk) was_running <= rst_n;

  reset_with_fills :
  cover property (was_running && !rst_n && fills_busy);
  reset_with_walks :
  cover property (was_running && !rst_n && walks_busy);
  reset_with_prefetch :
  cover property (was_running && !rst_n && prefetch_busy);
  reset_with_queue :
  cover property (was_running && !rst_n && queue_busy);
  reset_with_ibuf :
  cover property (was_running && !rst_n && ibuf_busy);

endmodule
