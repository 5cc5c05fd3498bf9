// FTQ flop array with one write port

module lvf_ftq_array
  import lvf_pkg::*;
#(
    parameter type         T       = logic,
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned READS   = 1
) (
    input logic clk,

    input logic                 write,
    input logic [FTQ_IDX_W-1:0] write_idx,
    input T                     write_data,

    input  logic [READS-1:0][FTQ_IDX_W-1:0] read_idx,
    output T     [READS-1:0]                read_data
);

  localparam int unsigned IDX_W = $clog2(ENTRIES);

  // Packed, so the array is built from flops and never taken for a RAM
  T [ENTRIES-1:0] entries;

  // Write
  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (write && write_idx[IDX_W-1:0] == IDX_W'(e)) begin
        entries[e] <= write_data;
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
