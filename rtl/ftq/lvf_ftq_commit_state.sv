// FTQ commit state per offset

module lvf_ftq_commit_state
  import lvf_pkg::*;
#(
    parameter int unsigned ENTRIES = 64
) (
    input logic clk,
    input logic rst_n,

    // s1 enqueue clears the entry
    input logic                 enq_write,
    input logic [FTQ_IDX_W-1:0] enq_idx,

    // Writeback, with the truncation of its own IFU redirect
    input logic                     wb_write,
    input logic [    FTQ_IDX_W-1:0] wb_idx,
    input logic [BLOCK_PARCELS-1:0] wb_op_valid,
    input logic [BLOCK_PARCELS-1:0] wb_keep,

    // Back-end truncation
    input logic                     trunc_write,
    input logic [    FTQ_IDX_W-1:0] trunc_idx,
    input logic [BLOCK_PARCELS-1:0] trunc_keep,

    // Commit lanes
    input logic     [COMMIT_LANES-1:0] cm_valid,
    input ftq_ptr_t [COMMIT_LANES-1:0] cm_ptr,
    input offset_t  [COMMIT_LANES-1:0] cm_offset,

    // Head summary
    input  logic [FTQ_IDX_W-1:0] head_idx,
    output logic                 head_open,
    output logic                 head_has_ops
);

  localparam int unsigned IDX_W = $clog2(ENTRIES);

  typedef enum logic [1:0] {
    CM_EMPTY     = 2'd0,
    CM_VALID     = 2'd1,
    CM_COMMITTED = 2'd2
  } commit_state_e;

  commit_state_e [     ENTRIES-1:0][BLOCK_PARCELS-1:0] state;

  // Decode each lane to one-hot entry and offset before the compare
  logic          [COMMIT_LANES-1:0][      ENTRIES-1:0] lane_entry;
  logic          [COMMIT_LANES-1:0][BLOCK_PARCELS-1:0] lane_offset;
  logic          [     ENTRIES-1:0][BLOCK_PARCELS-1:0] lane_hit;

  always_comb begin
    for (int lane = 0; lane < COMMIT_LANES; lane++) begin
      lane_entry[lane] = '0;
      lane_offset[lane] = '0;
      lane_entry[lane][cm_ptr[lane].idx[IDX_W-1:0]] = cm_valid[lane];
      lane_offset[lane][cm_offset[lane]] = 1'b1;
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int k = 0; k < BLOCK_PARCELS; k++) begin
        lane_hit[e][k] = 1'b0;
        for (int lane = 0; lane < COMMIT_LANES; lane++) begin
          lane_hit[e][k] = lane_hit[e][k] | (lane_entry[lane][e] & lane_offset[lane][k]);
        end
      end
    end
  end

  // Update every offset. A writeback may meet a truncation or commit lanes of its own entry,
  // for an op that was released before the block completed, and both then take effect.
  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int k = 0; k < BLOCK_PARCELS; k++) begin
        if (!rst_n) begin
          state[e][k] <= CM_EMPTY;
        end else if (enq_write && enq_idx[IDX_W-1:0] == IDX_W'(e)) begin
          state[e][k] <= CM_EMPTY;
        end else if (wb_write && wb_idx[IDX_W-1:0] == IDX_W'(e)) begin
          if (!wb_op_valid[k] || !wb_keep[k] || (trunc_write &&
                                                 trunc_idx[IDX_W-1:0] == IDX_W'(e) &&
                                                 !trunc_keep[k])) begin
            state[e][k] <= CM_EMPTY;
          end else if (lane_hit[e][k]) begin
            state[e][k] <= CM_COMMITTED;
          end else begin
            state[e][k] <= CM_VALID;
          end
        end else if (trunc_write && trunc_idx[IDX_W-1:0] == IDX_W'(e) && !trunc_keep[k]) begin
          state[e][k] <= CM_EMPTY;
        end else if (lane_hit[e][k] && state[e][k] == CM_VALID) begin
          state[e][k] <= CM_COMMITTED;
        end
      end
    end
  end

  // Summarize each entry, then select the head
  logic [ENTRIES-1:0] entry_open;
  logic [ENTRIES-1:0] entry_has_ops;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_open[e]    = 1'b0;
      entry_has_ops[e] = 1'b0;
      for (int k = 0; k < BLOCK_PARCELS; k++) begin
        entry_open[e]    = entry_open[e] | (state[e][k] == CM_VALID);
        entry_has_ops[e] = entry_has_ops[e] | (state[e][k] == CM_COMMITTED);
      end
    end
  end

  assign head_open    = entry_open[head_idx[IDX_W-1:0]];
  assign head_has_ops = entry_has_ops[head_idx[IDX_W-1:0]];

endmodule
