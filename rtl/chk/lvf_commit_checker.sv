// Commit unit checker

module lvf_commit_checker
  import lvf_pkg::*;
  import lvf_commit_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           head_valid,
    input ftq_ptr_t       head_ptr,
    input logic           head_has_ops,
    input vaddr_t         head_start_pc,
    input logic           head_consume,
    input logic           bpu_valid,
    input logic           bpu_ready,
    input update_packet_t packet
);

  // Room for every block the pipeline can hold
  localparam int unsigned TRACK_W = $clog2(COMMIT_STAGES) + 1;
  localparam int unsigned TRACK = 2 ** TRACK_W;

  logic                 took;
  logic                 sent;
  vaddr_t   [TRACK-1:0] track_pc;
  logic     [TRACK_W:0] track_wr;
  logic     [TRACK_W:0] track_rd;
  logic     [TRACK_W:0] pending;
  logic     [TRACK_W:0] wait_cycles;
  logic                 seen_consume;
  ftq_ptr_t             last_ptr;

  assign took    = head_consume && head_has_ops;
  assign sent    = bpu_valid && bpu_ready;
  assign pending = track_wr - track_rd;

  // Record the start PC of each block with ops, in commit order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_wr <= '0;
      track_rd <= '0;
    end else begin
      if (took) begin
        track_wr <= track_wr + 1'b1;
      end
      if (sent) begin
        track_rd <= track_rd + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (took) begin
      track_pc[track_wr[TRACK_W-1:0]] <= head_start_pc;
    end
  end

  // Count cycles in which a taken block has not reached the port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_cycles <= '0;
    end else if ((pending != '0) && !bpu_valid) begin
      wait_cycles <= wait_cycles + 1'b1;
    end else begin
      wait_cycles <= '0;
    end
  end

  // Remember the last pointer consumed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_consume <= 1'b0;
      last_ptr     <= '0;
    end else if (head_consume) begin
      seen_consume <= 1'b1;
      last_ptr     <= head_ptr;
    end
  end

  // Head handshake
  a_consume_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) head_consume |-> head_valid)
  else $error("head_consume without head_valid");

  a_empty_block_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && !head_has_ops |-> head_consume)
  else $error("block without ops not consumed at once");

  a_head_flows :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && bpu_ready |-> head_consume)
  else $error("head held while the BPU is ready");

  a_commit_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_consume && seen_consume |-> head_ptr == ftq_ptr_inc(
      last_ptr
  ))
  else $error("blocks consumed out of order");

  // Exactly one packet per block with ops
  a_packet_has_block :
  assert property (@(posedge clk) disable iff (!rst_n) sent |-> pending != '0)
  else $error("packet without a consumed block");

  a_packet_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent |-> packet.start_pc == track_pc[track_rd[TRACK_W-1:0]])
  else $error("packet for the wrong block");

  a_pipeline_depth :
  assert property (@(posedge clk) disable iff (!rst_n) pending <= (TRACK_W + 1)'(COMMIT_STAGES))
  else $error("more blocks in flight than the pipeline holds");

  a_packet_progress :
  assert property (@(posedge clk) disable iff (!rst_n) wait_cycles < (TRACK_W + 1)'(COMMIT_STAGES))
  else $error("a block did not reach the update port");

  // Update port handshake
  a_packet_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      bpu_valid && !bpu_ready |=> bpu_valid && $stable(
      packet
  ))
  else $error("packet changed while stalled");

  // Packet content
  a_taken_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      bpu_valid |-> (packet.br_taken & ~packet.br_valid) == 2'b00)
  else $error("br_taken outside br_valid");

  a_one_taken :
  assert property (@(posedge clk) disable iff (!rst_n) bpu_valid |-> packet.br_taken != 2'b11)
  else $error("two taken branches in one block");

  a_taken_has_cfi :
  assert property (@(posedge clk) disable iff (!rst_n)
      bpu_valid && (packet.br_taken != 2'b00) |-> packet.cfi_valid && packet.cfi_taken)
  else $error("taken branch without a taken cfi");

  a_slot0_branch :
  assert property (@(posedge clk) disable iff (!rst_n)
      bpu_valid && packet.new_entry.slot[0].valid |-> packet.new_entry.slot[0].kind == CFI_BRANCH)
  else $error("slot 0 holds a jump");

  a_invalid_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      bpu_valid && packet.ftb_write && !packet.new_entry.valid |-> packet.old_hit)
  else $error("invalid entry written over a miss");

  a_entry_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      bpu_valid |-> packet.new_entry.fall_through != '0)
  else $error("FTB entry built with an empty block at %h", packet.start_pc);

  a_hit_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
      bpu_valid && packet.old_hit && !packet.false_hit && !packet.ftb_write |->
      packet.new_entry == packet.old_entry)
  else $error("changed entry not written");

endmodule
