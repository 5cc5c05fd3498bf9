// MSHR ownership checker

module lvf_mshr_checker
  import lvf_pkg::*;
  import lvf_mem_pkg::*;
#(
    // Cycles a line may wait to be filled after its last beat
    parameter int unsigned FILL_BOUND = 1
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic        [LINES-1:0]            dm_valid,
    input logic        [LINES-1:0]            dm_pending,
    input mshr_key_t   [LINES-1:0]            dm_key,
    input logic        [  LINES:0][MSHRS-1:0] alloc,
    input mshr_state_e [MSHRS-1:0]            state,
    input mshr_key_t   [MSHRS-1:0]            key,
    input logic        [MSHRS-1:0]            drop,
    input logic                               ar_done,
    input mshr_id_t                           ar_done_id,
    input logic                               beat_valid,
    input mshr_id_t                           beat_id,
    input logic        [MSHRS-1:0]            done
);

  // Reads accepted on AR and their beats, kept per ID. A read still in
  // flight at reset may send its beats after it until its ID is used again,
  // and those beats are dropped.
  logic [MSHRS-1:0] busy_q;
  logic [MSHRS-1:0] stale_q;
  logic [MSHRS-1:0] second_q;
  logic [MSHRS-1:0] last_beat;
  logic             fresh_beat;

  assign fresh_beat = beat_valid && !stale_q[beat_id];

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      last_beat[m] = fresh_beat && beat_id == mshr_id_t'(m) && second_q[m];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q   <= '0;
      stale_q  <= stale_q | busy_q;
      second_q <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        if (ar_done && ar_done_id == mshr_id_t'(m)) begin
          busy_q[m]   <= 1'b1;
          stale_q[m]  <= 1'b0;
          second_q[m] <= 1'b0;
        end else if (fresh_beat && beat_id == mshr_id_t'(m)) begin
          busy_q[m]   <= !second_q[m];
          second_q[m] <= !second_q[m];
        end
      end
    end
  end

  // Live MSHRs own their line
  logic [MSHRS-1:0] live;
  logic             unique_ok;

  always_comb begin
    unique_ok = 1'b1;
    for (int m = 0; m < MSHRS; m++) begin
      live[m] = state[m] != MSHR_IDLE && !drop[m];
    end
    for (int a = 0; a < MSHRS; a++) begin
      for (int b = a + 1; b < MSHRS; b++) begin
        if (live[a] && live[b] && key[a] == key[b]) begin
          unique_ok = 1'b0;
        end
      end
    end
  end

  // Each allocation takes a distinct idle MSHR
  logic alloc_ok;

  always_comb begin
    logic [MSHRS-1:0] taken;
    taken    = '0;
    alloc_ok = 1'b1;
    for (int a = 0; a <= LINES; a++) begin
      if ((alloc[a] & taken) != '0 || (alloc[a] & (alloc[a] - 1'b1)) != '0) begin
        alloc_ok = 1'b0;
      end
      taken = taken | alloc[a];
    end
    for (int m = 0; m < MSHRS; m++) begin
      if (taken[m] && state[m] != MSHR_IDLE) begin
        alloc_ok = 1'b0;
      end
    end
  end

  // One read per ID, owned by the MSHR of that number
  logic ar_ok;
  logic beat_ok;
  logic busy_ok;

  assign ar_ok   = !ar_done || (!busy_q[ar_done_id] && state[ar_done_id] == MSHR_SENT);
  assign beat_ok = !fresh_beat || state[beat_id] == MSHR_DATA;

  always_comb begin
    busy_ok = 1'b1;
    for (int m = 0; m < MSHRS; m++) begin
      if (busy_q[m] != (state[m] == MSHR_DATA)) begin
        busy_ok = 1'b0;
      end
    end
  end

  // Neighbour protocol: the L2 answers only reads it was sent, and a read cut
  // by reset before the ID is used again. The two lines of a window are
  // distinct and asked for from line 0.
  logic l2_ok;
  logic window_ok;

  assign l2_ok = !beat_valid || busy_q[beat_id] || stale_q[beat_id];
  assign window_ok = (dm_valid & ~dm_pending) == '0 && (!dm_pending[1] || dm_pending[0]) &&
      (!dm_pending[1] || dm_key[0] != dm_key[1]);

  // A line waits to fill only in the cycle after its last beat, which the cache relies on to
  // register the fill from the beat
  logic [MSHRS-1:0] last_beat_q;
  logic             fill_fresh_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) last_beat_q <= '0;
    else last_beat_q <= last_beat;
  end

  always_comb begin
    fill_fresh_ok = 1'b1;
    for (int m = 0; m < MSHRS; m++) begin
      if (state[m] == MSHR_FILL && !last_beat_q[m]) fill_fresh_ok = 1'b0;
    end
  end

`ifdef LVF_FORMAL

  // Count the cycles since each MSHR's last beat
  localparam int unsigned LATE_W = $clog2(FILL_BOUND + 2);

  logic [MSHRS-1:0]             filling_q;
  logic [MSHRS-1:0][LATE_W-1:0] late_q;
  logic                         fill_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filling_q <= '0;
      late_q    <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        if (last_beat[m] && !done[m]) begin
          filling_q[m] <= 1'b1;
          late_q[m]    <= LATE_W'(1);
        end else if (done[m]) begin
          filling_q[m] <= 1'b0;
          late_q[m]    <= '0;
        end else if (filling_q[m] && late_q[m] <= LATE_W'(FILL_BOUND)) begin
          late_q[m] <= late_q[m] + LATE_W'(1);
        end
      end
    end
  end

  always_comb begin
    fill_ok = 1'b1;
    for (int m = 0; m < MSHRS; m++) begin
      if (filling_q[m] && !done[m] && late_q[m] >= LATE_W'(FILL_BOUND)) begin
        fill_ok = 1'b0;
      end
    end
  end

  assert property (@(posedge clk) !rst_n || unique_ok);
  assert property (@(posedge clk) !rst_n || alloc_ok);
  assert property (@(posedge clk) !rst_n || ar_ok);
  assert property (@(posedge clk) !rst_n || beat_ok);
  assert property (@(posedge clk) !rst_n || busy_ok);
  assert property (@(posedge clk) !rst_n || fill_ok);
  assert property (@(posedge clk) !rst_n || fill_fresh_ok);

  // Neighbour protocol, assumed in the proofs
  assume property (@(posedge clk) !rst_n || l2_ok);
  assume property (@(posedge clk) !rst_n || window_ok);

`else

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Ownership
  one_mshr_per_line :
  assert property (unique_ok)
  else $error("two live MSHRs hold the same line");

  alloc_idle_only :
  assert property (alloc_ok)
  else $error("an allocation took a busy MSHR or one taken twice in a cycle");

  read_per_owner :
  assert property (ar_ok)
  else $error("AXI read accepted for an ID that is busy or not waiting to send");

  beat_to_owner :
  assert property (beat_ok)
  else $error("AXI beat for an MSHR that is not waiting for data");

  busy_matches_owner :
  assert property (busy_ok)
  else $error("outstanding AXI reads differ from the MSHRs waiting for data");

  // Completion after the last beat
  for (genvar m = 0; m < MSHRS; m++) begin : g_fill
    fill_within_bound :
    assert property (last_beat[m] |-> ##[0:FILL_BOUND] done[m])
    else $error("MSHR %0d not done within %0d cycles of its last beat", m, FILL_BOUND);
  end

  fill_after_last_beat :
  assert property (fill_fresh_ok)
  else $error("an MSHR waits to fill later than the cycle after its last beat");

  // Neighbour protocol
  beat_for_read_sent :
  assert property (l2_ok)
  else $error("AXI beat on an ID with no outstanding read");

  window_lines :
  assert property (window_ok)
  else $error("F2 line misses not distinct or not from line 0");

`endif

endmodule
