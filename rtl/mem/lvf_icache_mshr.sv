// Instruction cache miss registers

module lvf_icache_mshr
  import lvf_pkg::*;
  import lvf_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fence_i,

    // Demand line misses at F2
    input  logic        [LINES-1:0] dm_valid,
    input  logic        [LINES-1:0] dm_pending,
    input  mshr_key_t   [LINES-1:0] dm_key,
    input  logic                    dm_user,
    output mshr_grant_t [LINES-1:0] dm_grant,

    // Prefetch misses
    input  logic      pf_valid,
    input  mshr_key_t pf_key,
    input  logic      pf_user,
    output logic      pf_present,
    output logic      pf_alloc,

    // Address channel
    output logic       ar_req_valid,
    output mshr_id_t   ar_req_id,
    output line_addr_t ar_req_line,
    output logic       ar_req_user,
    input  logic       ar_req_take,
    input  logic       ar_done,
    input  mshr_id_t   ar_done_id,

    // Data beats
    input logic                      beat_valid,
    input mshr_id_t                  beat_id,
    input logic     [AXI_DATA_W-1:0] beat_data,
    input logic                      beat_error,

    // Line of a last beat, which the cache registers for the next cycle's fill
    output logic                      line_valid,
    output mshr_key_t                 line_key,
    output logic      [LINE_BITS-1:0] line_data,

    // Fill, written in the cycle it is offered
    output logic      fill_valid,
    output mshr_id_t  fill_id,
    output mshr_key_t fill_key,

    // MSHRs that finish this cycle
    output logic [MSHRS-1:0] done,
    output logic [MSHRS-1:0] done_error
);

  localparam int unsigned ALLOCS = LINES + 1;
  localparam int unsigned PF_ALLOC = LINES;

  typedef logic [MSHRS-1:0] mshr_mask_t;

  mshr_state_e [MSHRS-1:0]                state_q;
  mshr_key_t   [MSHRS-1:0]                key_q;
  mshr_mask_t                             user_q;
  mshr_mask_t                             drop_q;
  mshr_mask_t                             error_q;
  mshr_mask_t                             second_q;
  logic        [MSHRS-1:0][BANK_BITS-1:0] buffer_q;
  mshr_mask_t  [MSHRS-1:0]                older_q;

  mshr_mask_t                             idle;
  mshr_mask_t                             live;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      idle[m] = (state_q[m] == MSHR_IDLE);
      live[m] = !idle[m] && !drop_q[m];
    end
  end

  // Return the lowest set bit as a one-hot mask
  function automatic mshr_mask_t lowest(mshr_mask_t mask);
    return mask & (~mask + mshr_mask_t'(1));
  endfunction

  function automatic mshr_id_t encode(mshr_mask_t onehot);
    mshr_id_t id;
    id = '0;
    for (int m = 0; m < MSHRS; m++) begin
      id = id | (mshr_id_t'(m) & {MSHR_ID_W{onehot[m]}});
    end
    return id;
  endfunction

  // Beats and completions
  mshr_mask_t beat_hit;
  mshr_mask_t last_beat;
  mshr_mask_t fill_pick;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      beat_hit[m]  = beat_valid && (beat_id == mshr_id_t'(m)) && (state_q[m] == MSHR_DATA);
      last_beat[m] = beat_hit[m] && second_q[m];
    end
  end

  always_comb begin
    mshr_mask_t ready;
    for (int m = 0; m < MSHRS; m++) begin
      ready[m] = (state_q[m] == MSHR_FILL) && !drop_q[m];
    end
    fill_pick = lowest(ready);
  end

  assign fill_valid = fill_pick != '0;
  assign fill_id = encode(fill_pick);
  assign fill_key = key_q[fill_id];

  // Pass the line on with its last beat. Only the first beat is buffered, because an MSHR fills in
  // the cycle after its last beat and no two MSHRs wait to fill at once.
  assign line_valid = last_beat != '0;
  assign line_key = key_q[beat_id];
  assign line_data = {beat_data, buffer_q[beat_id]};

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      logic failed;
      failed = error_q[m] || beat_error;
      done_error[m] = last_beat[m] && failed;
      done[m] = (last_beat[m] && (failed || drop_q[m])) || fill_pick[m] ||
          ((state_q[m] == MSHR_FILL) && drop_q[m]);
    end
  end

  // Return the highest set bit as a one-hot mask
  function automatic mshr_mask_t highest(mshr_mask_t mask);
    mshr_mask_t pick;
    pick = '0;
    for (int m = 0; m < MSHRS; m++) begin
      if (mask[m]) pick = mshr_mask_t'(1) << m;
    end
    return pick;
  endfunction

  // Merge with a live MSHR of the same line, or allocate the lowest free one
  mshr_mask_t [ALLOCS-1:0] alloc;
  mshr_mask_t [ LINES-1:0] dm_alloc;
  mshr_mask_t              pf_pick;
  mshr_mask_t [ LINES-1:0] dm_match;
  logic       [       2:0] idle_count;
  logic       [       2:0] pf_need;

  always_comb begin
    mshr_mask_t free;
    free     = idle;
    dm_alloc = '0;
    for (int r = 0; r < LINES; r++) begin
      mshr_mask_t pick;
      for (int m = 0; m < MSHRS; m++) begin
        dm_match[r][m] = live[m] && (key_q[m] == dm_key[r]);
      end
      pick = lowest(free);
      dm_grant[r] = '0;
      if (dm_match[r] != '0) begin
        dm_grant[r].wait_valid = (dm_match[r] & done) == '0;
        dm_grant[r].wait_id = encode(dm_match[r]);
        dm_grant[r].done_error = (dm_match[r] & done_error) != '0;
      end else if (pick != '0) begin
        dm_grant[r].wait_valid = 1'b1;
        dm_grant[r].wait_id = encode(pick);
        if (dm_valid[r]) begin
          dm_alloc[r] = pick;
          free = free & ~pick;
        end
      end else begin
        dm_grant[r].full = 1'b1;
      end
    end
  end

  // Keep the prefetch off the demand path: it counts every line that F2 could allocate and takes
  // the highest free MSHR, so the demand picks never need to be known first.
  always_comb begin
    idle_count = '0;
    pf_need = 3'(MSHR_PREFETCH_RESERVE);
    for (int m = 0; m < MSHRS; m++) begin
      idle_count = idle_count + 3'(idle[m]);
    end
    for (int r = 0; r < LINES; r++) begin
      pf_need = pf_need + 3'(dm_pending[r]);
    end

    pf_present = 1'b0;
    for (int m = 0; m < MSHRS; m++) begin
      pf_present = pf_present || (live[m] && (key_q[m] == pf_key));
    end
    for (int r = 0; r < LINES; r++) begin
      pf_present = pf_present || (dm_pending[r] && (dm_key[r] == pf_key));
    end
    pf_present = pf_present && pf_valid;
    pf_alloc = pf_valid && !pf_present && (idle_count > pf_need);
    pf_pick = pf_alloc ? highest(idle) : '0;
  end

  assign alloc = {pf_pick, dm_alloc};

  // Offer the oldest MSHR waiting for the address channel
  mshr_mask_t ar_pick;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      ar_pick[m] = (state_q[m] == MSHR_ADDR);
      for (int n = 0; n < MSHRS; n++) begin
        if ((state_q[n] == MSHR_ADDR) && older_q[n][m]) ar_pick[m] = 1'b0;
      end
    end
  end

  assign ar_req_valid = ar_pick != '0;
  assign ar_req_id = encode(ar_pick);
  assign ar_req_line = {key_q[ar_req_id].ppn, key_q[ar_req_id].set[PAGE_LINE_W-1:0]};
  assign ar_req_user = user_q[ar_req_id];

  // Age order: each new MSHR is younger than every other
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older_q <= '0;
    end else begin
      for (int a = 0; a < ALLOCS; a++) begin
        for (int m = 0; m < MSHRS; m++) begin
          if (alloc[a][m]) begin
            older_q[m] <= '0;
            for (int n = 0; n < MSHRS; n++) begin
              if (n != m) older_q[n][m] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // MSHR states
  for (genvar m = 0; m < MSHRS; m++) begin : g_mshr
    logic      allocated;
    mshr_key_t alloc_key;
    logic      alloc_user;

    always_comb begin
      allocated  = 1'b0;
      alloc_key  = pf_key;
      alloc_user = pf_user;
      for (int r = 0; r < LINES; r++) begin
        if (alloc[r][m]) begin
          allocated  = 1'b1;
          alloc_key  = dm_key[r];
          alloc_user = dm_user;
        end
      end
      if (alloc[PF_ALLOC][m]) allocated = 1'b1;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state_q[m]  <= MSHR_IDLE;
        drop_q[m]   <= 1'b0;
        error_q[m]  <= 1'b0;
        second_q[m] <= 1'b0;
      end else begin
        case (state_q[m])
          MSHR_IDLE: begin
            if (allocated) begin
              state_q[m]  <= MSHR_ADDR;
              drop_q[m]   <= 1'b0;
              error_q[m]  <= 1'b0;
              second_q[m] <= 1'b0;
            end
          end
          MSHR_ADDR: begin
            if (ar_req_take && (ar_req_id == mshr_id_t'(m))) state_q[m] <= MSHR_SENT;
          end
          MSHR_SENT: begin
            if (ar_done && (ar_done_id == mshr_id_t'(m))) state_q[m] <= MSHR_DATA;
          end
          MSHR_DATA: begin
            if (beat_hit[m]) begin
              second_q[m] <= 1'b1;
              error_q[m]  <= error_q[m] || beat_error;
              if (second_q[m]) state_q[m] <= done[m] ? MSHR_IDLE : MSHR_FILL;
            end
          end
          MSHR_FILL: begin
            if (done[m]) state_q[m] <= MSHR_IDLE;
          end
          default: state_q[m] <= MSHR_IDLE;
        endcase

        if (fence_i && !idle[m]) drop_q[m] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (allocated) begin
        key_q[m]  <= alloc_key;
        user_q[m] <= alloc_user;
      end
    end

    // Keep the first beat, bytes 0 to 31 of the line
    always_ff @(posedge clk) begin
      if (beat_hit[m] && !second_q[m]) buffer_q[m] <= beat_data;
    end
  end

endmodule
