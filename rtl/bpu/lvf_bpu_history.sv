// Global, path and folded history

module lvf_bpu_history
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            s0_fire,
    input  s0_source_e                      s0_source,
    input  logic                            s1_advance,
    input  path_info_t                      s1_path,
    input  hist_shift_t                     s1_shift,
    input  path_info_t                      s2_path,
    input  hist_shift_t                     s2_shift,
    input  path_info_t                      s3_path,
    input  hist_shift_t                     s3_shift,
    input  hist_state_t                     restart_state,
    input  hist_oldest_t                    restart_oldest,
    input  logic          [            1:0] restart_slot_valid,
    input  offset_t       [            1:0] restart_slot_offset,
    input  logic          [PATH_HIST_W-1:0] restart_start_bits,
    input  offset_t                         restart_cfi_offset,
    input  logic                            restart_cfi_valid,
    input  logic                            restart_cfi_taken,
    input  cfi_kind_e                       restart_cfi_kind,
    output bpu_snapshot_t                   s1_snapshot,
    output hist_state_t                     s0_hist
);

  logic         [    GHIST_W-1:0] ghist_q;
  logic                           write_valid_q;
  logic         [GHIST_PTR_W-1:0] write_ptr_q;
  hist_shift_t                    write_shift_q;

  hist_state_t                    s1_state_q;
  hist_state_t                    s2_state_q;
  hist_state_t                    s3_state_q;
  hist_oldest_t                   s1_oldest;
  hist_oldest_t                   s2_oldest_q;
  hist_oldest_t                   s3_oldest_q;

  hist_shift_t                    restart_shift;
  path_info_t                     restart_path;
  hist_state_t                    restart_after;
  hist_state_t                    s1_after;
  hist_state_t                    s2_after;
  hist_state_t                    s3_after;
  hist_state_t                    s0_state;
  logic         [GHIST_PTR_W-1:0] s0_write_ptr;
  hist_shift_t                    s0_write_shift;

  // Read the two bits each window drops next
  function automatic logic [1:0] window_end(logic [GHIST_W-1:0] ghist, logic [GHIST_PTR_W-1:0] ptr,
                                            logic [GHIST_PTR_W-1:0] len);
    logic [GHIST_PTR_W-1:0] first;
    logic [GHIST_PTR_W-1:0] second;
    first  = ptr - len;
    second = first + GHIST_PTR_W'(1);
    return {ghist[second], ghist[first]};
  endfunction

  always_comb begin
    s1_oldest.t0 = window_end(ghist_q, s1_state_q.ghist_ptr, GHIST_PTR_W'(HIST_LEN_0));
    s1_oldest.t1 = window_end(ghist_q, s1_state_q.ghist_ptr, GHIST_PTR_W'(HIST_LEN_1));
    s1_oldest.t2 = window_end(ghist_q, s1_state_q.ghist_ptr, GHIST_PTR_W'(HIST_LEN_2));
    s1_oldest.t3 = window_end(ghist_q, s1_state_q.ghist_ptr, GHIST_PTR_W'(HIST_LEN_3));
  end

  // Rebuild the redirected block's bits. Predicted slots before the offset
  // were not taken, and the redirecting branch adds its own outcome. A block
  // never shifts more than two bits, so a third branch is left out.
  always_comb begin
    logic [1:0] earlier;
    logic own;
    earlier = 2'(restart_slot_valid[0] && restart_slot_offset[0] < restart_cfi_offset) +
        2'(restart_slot_valid[1] && restart_slot_offset[1] < restart_cfi_offset);
    own = restart_cfi_valid && restart_cfi_kind == CFI_BRANCH;
    restart_shift = '0;
    case (earlier)
      2'd0: begin
        restart_shift.count = {1'b0, own};
        restart_shift.first = own && restart_cfi_taken;
      end
      2'd1: begin
        restart_shift.count  = own ? 2'd2 : 2'd1;
        restart_shift.second = own && restart_cfi_taken;
      end
      default: restart_shift.count = 2'd2;
    endcase
  end

  assign restart_path = '{
          taken: restart_cfi_valid && restart_cfi_taken,
          start_bits: restart_start_bits,
          offset: restart_cfi_offset
      };

  // Advance every candidate source
  always_comb begin
    restart_after = hist_advance(restart_state, restart_oldest, restart_shift, restart_path);
    s1_after = hist_advance(s1_state_q, s1_oldest, s1_shift, s1_path);
    s2_after = hist_advance(s2_state_q, s2_oldest_q, s2_shift, s2_path);
    s3_after = hist_advance(s3_state_q, s3_oldest_q, s3_shift, s3_path);
  end

  // Select the state for s0 and the bits it writes
  always_comb begin
    s0_state = '0;
    s0_write_ptr = '0;
    s0_write_shift = '0;
    case (s0_source)
      S0_RESTART: begin
        s0_state = restart_after;
        s0_write_ptr = restart_state.ghist_ptr;
        s0_write_shift = restart_shift;
      end
      S0_S3: begin
        s0_state = s3_after;
        s0_write_ptr = s3_state_q.ghist_ptr;
        s0_write_shift = s3_shift;
      end
      S0_S2: begin
        s0_state = s2_after;
        s0_write_ptr = s2_state_q.ghist_ptr;
        s0_write_shift = s2_shift;
      end
      S0_S1: begin
        s0_state = s1_after;
        s0_write_ptr = s1_state_q.ghist_ptr;
        s0_write_shift = s1_shift;
      end
      default: ;
    endcase
  end

  assign s0_hist = s0_state;

  // Write the buffer one cycle late, which no window can see because none
  // reads a bit that young
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      ghist_q <= '0;
    end else begin
      write_valid_q <= s0_fire && s0_write_shift.count != 2'd0;
      if (write_valid_q) begin
        ghist_q[write_ptr_q] <= write_shift_q.first;
        if (write_shift_q.count == 2'd2) begin
          ghist_q[write_ptr_q+GHIST_PTR_W'(1)] <= write_shift_q.second;
        end
      end
    end
  end

  // Carry each block's state down the pipeline
  always_ff @(posedge clk) begin
    if (s0_fire) begin
      s1_state_q <= s0_state;
      write_ptr_q <= s0_write_ptr;
      write_shift_q <= s0_write_shift;
    end
    if (s1_advance) begin
      s2_state_q  <= s1_state_q;
      s2_oldest_q <= s1_oldest;
    end
    s3_state_q  <= s2_state_q;
    s3_oldest_q <= s2_oldest_q;
  end

  always_comb begin
    s1_snapshot = '0;
    s1_snapshot.ghist_ptr = s1_state_q.ghist_ptr;
    s1_snapshot.path_hist = s1_state_q.path_hist;
    s1_snapshot.folded_hist = s1_state_q.folded_hist;
    s1_snapshot.hist_oldest = s1_oldest;
  end

endmodule
