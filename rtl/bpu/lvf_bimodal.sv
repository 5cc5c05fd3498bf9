// Bimodal base predictor

module lvf_bimodal
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
(
    input  logic                    clk,
    input  logic                    init_valid,
    input  logic   [INIT_ROW_W-1:0] init_row,
    input  vaddr_t                  s1_pc,
    output ctr2_t  [           1:0] s1_ctr,
    input  logic                    train_valid,
    input  vaddr_t                  train_pc,
    input  logic   [           1:0] train_br_valid,
    input  logic   [           1:0] train_br_taken
);

  localparam ctr2_t CTR_INIT = 2'b10;
  localparam int unsigned ROW_SHIFT = BIM_INDEX_W - INIT_ROW_W;

  ctr2_t [1:0] ctr_q[BIM_ENTRIES];
  logic [BIM_INDEX_W-1:0] train_index;
  ctr2_t [1:0] train_next;

  assign s1_ctr = ctr_q[bim_index(s1_pc)];

  // Step the counters of the branch slots that executed
  assign train_index = bim_index(train_pc);
  always_comb begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      train_next[slot] = train_br_valid[slot] ?
          ctr_step(ctr_q[train_index][slot], train_br_taken[slot]) : ctr_q[train_index][slot];
    end
  end

  // Clear to weakly taken during the walk, then train
  always_ff @(posedge clk) begin
    if (init_valid) begin
      for (int unsigned entry = 0; entry < BIM_ROW_ENTRIES; entry++) begin
        ctr_q[{init_row, ROW_SHIFT'(entry)}] <= {CTR_INIT, CTR_INIT};
      end
    end else if (train_valid) begin
      ctr_q[train_index] <= train_next;
    end
  end

endmodule
