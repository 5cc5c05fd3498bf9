// FTQ fetch-target queue

module lvf_ftq_target_queue
  import lvf_pkg::*;
#(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned READS   = 1
) (
    input logic clk,

    // s1 enqueue
    input logic                        enq_write,
    input logic        [FTQ_IDX_W-1:0] enq_idx,
    input block_pred_t                 enq_pred,

    // s2 and s3 results
    input logic                        s2_write,
    input logic        [FTQ_IDX_W-1:0] s2_idx,
    input block_pred_t                 s2_pred,
    input logic                        s3_write,
    input logic        [FTQ_IDX_W-1:0] s3_idx,
    input block_pred_t                 s3_pred,

    // Redirect update of the end fields. Start PC, FTB hit and slots stay.
    input logic                        redirect_write,
    input logic        [FTQ_IDX_W-1:0] redirect_idx,
    /* verilator lint_off UNUSEDSIGNAL */
    input block_pred_t                 redirect_end,
    /* verilator lint_on UNUSEDSIGNAL */

    // Read ports
    input  logic        [READS-1:0][FTQ_IDX_W-1:0] read_idx,
    output block_pred_t [READS-1:0]                read_data
);

  localparam int unsigned IDX_W = $clog2(ENTRIES);

  // Packed, so the array is built from flops and never taken for a RAM
  block_pred_t [ENTRIES-1:0] entries;

  // Write. A stage result for a dead slot meets the enqueue only when the
  // BPU breaks its protocol, and then the new allocation wins.
  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (enq_write && enq_idx[IDX_W-1:0] == IDX_W'(e)) begin
        entries[e] <= enq_pred;
      end else if (redirect_write && redirect_idx[IDX_W-1:0] == IDX_W'(e)) begin
        entries[e].next_pc      <= redirect_end.next_pc;
        entries[e].taken        <= redirect_end.taken;
        entries[e].taken_offset <= redirect_end.taken_offset;
        entries[e].taken_is_rvc <= redirect_end.taken_is_rvc;
        entries[e].fall_through <= redirect_end.fall_through;
      end else if (s3_write && s3_idx[IDX_W-1:0] == IDX_W'(e)) begin
        entries[e] <= s3_pred;
      end else if (s2_write && s2_idx[IDX_W-1:0] == IDX_W'(e)) begin
        entries[e] <= s2_pred;
      end
    end
  end

  // Read
  always_comb begin
    for (int r = 0; r < READS; r++) begin
      read_data[r] = entries[read_idx[r][IDX_W-1:0]];
    end
  end

endmodule
