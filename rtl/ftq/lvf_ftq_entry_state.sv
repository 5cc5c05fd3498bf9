// FTQ hit, sent, final and resolution state

module lvf_ftq_entry_state
  import lvf_pkg::*;
#(
    parameter int unsigned ENTRIES = 64
) (
    input logic clk,
    input logic rst_n,

    // s1 enqueue clears the entry
    input logic                 enq_write,
    input logic [FTQ_IDX_W-1:0] enq_idx,
    input logic                 enq_sent,

    // Fetch request
    input logic                 req_fire,
    input logic [FTQ_IDX_W-1:0] req_idx,

    // s3 prediction written
    input logic                 s3_write,
    input logic [FTQ_IDX_W-1:0] s3_idx,

    // Predictor entry and meta written
    input logic                 ftb_write,
    input logic [FTQ_IDX_W-1:0] ftb_idx,
    input logic                 ftb_hit,
    input logic                 meta_write,
    input logic [FTQ_IDX_W-1:0] meta_idx,

    // False hit from the check stage
    input logic                 false_hit_write,
    input logic [FTQ_IDX_W-1:0] false_hit_idx,

    // Redirect resolution
    input logic                        redirect_write,
    input logic    [    FTQ_IDX_W-1:0] redirect_idx,
    input logic    [BLOCK_PARCELS-1:0] redirect_keep,
    input logic    [BLOCK_PARCELS-1:0] redirect_mispredict,
    input logic                        redirect_taken,
    input offset_t                     redirect_offset,
    input vaddr_t                      redirect_target,

    // Reads
    input  logic    [    FTQ_IDX_W-1:0] sent_idx,
    output logic                        sent,
    input  logic    [    FTQ_IDX_W-1:0] sent_after_idx,
    output logic                        sent_after,
    input  logic    [    FTQ_IDX_W-1:0] final_idx,
    output logic                        final_pred,
    input  logic    [    FTQ_IDX_W-1:0] head_idx,
    output logic                        head_ftb_hit,
    output logic                        head_ftb_written,
    output logic                        head_false_hit,
    output logic                        head_meta_written,
    output logic    [BLOCK_PARCELS-1:0] head_mispredict,
    output logic                        head_resolved,
    output logic                        head_resolved_taken,
    output offset_t                     head_resolved_offset,
    output vaddr_t                      head_resolved_target
);

  localparam int unsigned IDX_W = $clog2(ENTRIES);

  // Redirect pending on the mispredict bits
  logic                     mispredict_write;
  logic [        IDX_W-1:0] mispredict_idx;
  logic [BLOCK_PARCELS-1:0] mispredict_keep;
  logic [BLOCK_PARCELS-1:0] mispredict_set;

  typedef enum logic [1:0] {
    HIT_MISS  = 2'd0,
    HIT_HIT   = 2'd1,
    HIT_FALSE = 2'd2
  } hit_state_e;

  logic       [ENTRIES-1:0]                    sent_q;
  logic       [ENTRIES-1:0]                    final_q;
  hit_state_e [ENTRIES-1:0]                    hit_q;
  logic       [ENTRIES-1:0]                    ftb_written_q;
  logic       [ENTRIES-1:0]                    meta_written_q;
  logic       [ENTRIES-1:0][BLOCK_PARCELS-1:0] mispredict_q;
  logic       [ENTRIES-1:0]                    resolved_q;
  logic       [ENTRIES-1:0]                    resolved_taken_q;
  offset_t    [ENTRIES-1:0]                    resolved_offset_q;
  vaddr_t     [ENTRIES-1:0]                    resolved_target_q;

  // Apply a redirect to the mispredict bits one cycle late, from flops. Its
  // mask comes from the redirect offset late in the cycle and would otherwise
  // be driven to every entry. The head read sees the pending update through
  // a bypass, so the late write is not visible at the ports.
  function automatic logic [BLOCK_PARCELS-1:0] mispredict_update(logic [BLOCK_PARCELS-1:0] bits,
                                                                 logic [BLOCK_PARCELS-1:0] keep,
                                                                 logic [BLOCK_PARCELS-1:0] set);
    return (bits & keep) | set;
  endfunction

  // Hold the redirect, unless s1 rewrites its slot in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mispredict_write <= 1'b0;
    end else begin
      mispredict_write <= redirect_write &&
          !(enq_write && enq_idx[IDX_W-1:0] == redirect_idx[IDX_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (redirect_write) begin
      mispredict_idx  <= redirect_idx[IDX_W-1:0];
      mispredict_keep <= redirect_keep;
      mispredict_set  <= redirect_mispredict;
    end
  end

  // Update flags
  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (!rst_n) begin
        sent_q[e]            <= 1'b0;
        final_q[e]           <= 1'b0;
        hit_q[e]             <= HIT_MISS;
        ftb_written_q[e]     <= 1'b0;
        meta_written_q[e]    <= 1'b0;
        mispredict_q[e]      <= '0;
        resolved_q[e]        <= 1'b0;
        resolved_taken_q[e]  <= 1'b0;
        resolved_offset_q[e] <= '0;
      end else if (enq_write && enq_idx[IDX_W-1:0] == IDX_W'(e)) begin
        sent_q[e]            <= enq_sent;
        final_q[e]           <= 1'b0;
        hit_q[e]             <= HIT_MISS;
        ftb_written_q[e]     <= 1'b0;
        meta_written_q[e]    <= 1'b0;
        mispredict_q[e]      <= '0;
        resolved_q[e]        <= 1'b0;
        resolved_taken_q[e]  <= 1'b0;
        resolved_offset_q[e] <= '0;
      end else begin
        if (req_fire && req_idx[IDX_W-1:0] == IDX_W'(e)) begin
          sent_q[e] <= 1'b1;
        end

        if ((s3_write && s3_idx[IDX_W-1:0] == IDX_W'(e)) ||
            (redirect_write && redirect_idx[IDX_W-1:0] == IDX_W'(e))) begin
          final_q[e] <= 1'b1;
        end

        if (false_hit_write && false_hit_idx[IDX_W-1:0] == IDX_W'(e)) begin
          hit_q[e] <= HIT_FALSE;
        end else if (ftb_write && ftb_idx[IDX_W-1:0] == IDX_W'(e) && hit_q[e] != HIT_FALSE) begin
          hit_q[e] <= ftb_hit ? HIT_HIT : HIT_MISS;
        end

        if (ftb_write && ftb_idx[IDX_W-1:0] == IDX_W'(e)) begin
          ftb_written_q[e] <= 1'b1;
        end

        if (meta_write && meta_idx[IDX_W-1:0] == IDX_W'(e)) begin
          meta_written_q[e] <= 1'b1;
        end

        if (mispredict_write && mispredict_idx == IDX_W'(e)) begin
          mispredict_q[e] <= mispredict_update(mispredict_q[e], mispredict_keep, mispredict_set);
        end

        if (redirect_write && redirect_idx[IDX_W-1:0] == IDX_W'(e)) begin
          resolved_q[e]        <= 1'b1;
          resolved_taken_q[e]  <= redirect_taken;
          resolved_offset_q[e] <= redirect_offset;
        end
      end
    end
  end

  // Resolved target is data
  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (redirect_write && redirect_idx[IDX_W-1:0] == IDX_W'(e)) begin
        resolved_target_q[e] <= redirect_target;
      end
    end
  end

  // Reads, with the pending update bypassed to the head
  logic [        IDX_W-1:0] head;
  logic                     head_pending;
  logic [BLOCK_PARCELS-1:0] head_mispredict_next;

  assign head_pending = mispredict_write && mispredict_idx == head;
  assign head_mispredict_next = mispredict_update(
      mispredict_q[head], mispredict_keep, mispredict_set
  );

  assign head = head_idx[IDX_W-1:0];
  assign sent = sent_q[sent_idx[IDX_W-1:0]];
  assign sent_after = sent_q[sent_after_idx[IDX_W-1:0]];
  assign final_pred = final_q[final_idx[IDX_W-1:0]];

  assign head_ftb_hit = ftb_written_q[head] && hit_q[head] != HIT_MISS;
  assign head_ftb_written = ftb_written_q[head];
  assign head_false_hit = hit_q[head] == HIT_FALSE;
  assign head_meta_written = meta_written_q[head];
  assign head_mispredict = head_pending ? head_mispredict_next : mispredict_q[head];
  assign head_resolved = resolved_q[head];
  assign head_resolved_taken = resolved_taken_q[head];
  assign head_resolved_offset = resolved_offset_q[head];
  assign head_resolved_target = resolved_target_q[head];

endmodule
