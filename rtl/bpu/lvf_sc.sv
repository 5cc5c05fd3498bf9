// Statistical corrector

module lvf_sc
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
  import lvf_tage_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         init_valid,
    input  logic        [INIT_ROW_W-1:0] init_row,
    input  logic                         s0_valid,
    input  vaddr_t                       s0_pc,
    input  hist_state_t                  s0_hist,
    input  tage_meta_t                   s2_tage_meta,
    output logic        [  BR_SLOTS-1:0] s2_confident,
    output logic        [  BR_SLOTS-1:0] s2_sc_taken,
    output sc_meta_t                     s2_meta,
    input  logic                         train_valid,
    input  vaddr_t                       train_pc,
    input  hist_state_t                  train_hist,
    input  logic        [  BR_SLOTS-1:0] train_br_valid,
    input  logic        [  BR_SLOTS-1:0] train_br_taken,
    input  tage_meta_t                   train_tage_meta,
    input  sc_meta_t                     train_meta
);

  localparam logic signed [SC_TC_W-1:0] TC_HIGH = SC_TC_W'(SC_TC_LIMIT);
  localparam logic signed [SC_TC_W-1:0] TC_LOW = -SC_TC_W'(SC_TC_LIMIT);
  localparam logic signed [SC_TC_W-1:0] TC_ONE = SC_TC_W'(1);

  // Write of one table, made in the cycle after training
  typedef struct packed {
    logic                   valid;
    sc_index_t              index;
    logic [SC_ROW_BITS-1:0] data;
    logic [SC_ROW_BITS-1:0] mask;
  } table_write_t;

  logic                           s1_read_q;
  sc_index_t                      s1_index_q  [SC_TABLES];
  logic         [SC_ROW_BITS-1:0] s2_row      [SC_TABLES];
  logic         [ SC_THETA_W-1:0] theta_q;
  logic signed  [    SC_TC_W-1:0] tc_q;
  sc_index_t                      train_index [SC_TABLES];
  logic         [   BR_SLOTS-1:0] train_slot;
  logic signed  [    SC_TC_W-1:0] tc_sum;
  logic signed  [    SC_TC_W-1:0] tc_next;
  table_write_t                   train_write [SC_TABLES];
  logic         [  SC_TABLES-1:0] write_valid;
  sc_index_t                      write_index [SC_TABLES];
  logic         [SC_ROW_BITS-1:0] write_data  [SC_TABLES];
  logic         [SC_ROW_BITS-1:0] write_mask  [SC_TABLES];
  logic         [  SC_TABLES-1:0] late_valid;
  sc_index_t                      late_index  [SC_TABLES];
  logic         [SC_ROW_BITS-1:0] late_data   [SC_TABLES];
  logic         [SC_ROW_BITS-1:0] late_mask   [SC_TABLES];

  // Register the s0 index and read in s1, so that the s0 select does not
  // reach the row multiplexers. Training writes wait a cycle longer to match,
  // so a lookup still sees the packets of two cycles before its s0. The row
  // read in a block's first s1 cycle stays in the RAM's output register until
  // its s2 cycle, because the next read is in the next block's first s1
  // cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_read_q <= 1'b0;
    end else begin
      s1_read_q <= s0_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_valid) begin
      for (int unsigned t = 0; t < SC_TABLES; t++) s1_index_q[t] <= sc_index(s0_pc, s0_hist, t);
    end
  end

  // s1: read every table for s2
  for (genvar t = 0; t < SC_TABLES; t++) begin : g_table
    logic                   wen;
    logic [ SC_INDEX_W-1:0] waddr;
    logic [SC_ROW_BITS-1:0] wdata;
    logic [SC_ROW_BITS-1:0] wmask;

    // Give the write port to the walk, else to the training write
    always_comb begin
      if (init_valid) begin
        wen   = init_row < INIT_ROW_W'(SC_ROWS);
        waddr = init_row[SC_INDEX_W-1:0];
        wdata = '0;
        wmask = '1;
      end else begin
        wen   = late_valid[t];
        waddr = late_index[t];
        wdata = late_data[t];
        wmask = late_mask[t];
      end
    end

    lvf_sram_1r1w #(
        .DEPTH(SC_ROWS),
        .WIDTH(SC_ROW_BITS)
    ) u_sram (
        .clk  (clk),
        .ren  (s1_read_q),
        .raddr(s1_index_q[t]),
        .rdata(s2_row[t]),
        .wen  (wen),
        .waddr(waddr),
        .wdata(wdata),
        .wmask(wmask)
    );
  end

  // s2: both sums of each slot are formed before the TAGE direction picks one
  always_comb begin
    for (int unsigned slot = 0; slot < BR_SLOTS; slot++) begin
      sc_slot_meta_t ctrs[2];
      sc_sum_t total[2];
      sc_sum_t chosen;
      for (int unsigned dir = 0; dir < 2; dir++) begin
        for (int unsigned t = 0; t < SC_TABLES; t++) begin
          ctrs[dir].ctr[t] = s2_row[t][(2*slot+dir)*SC_CTR_W+:SC_CTR_W];
        end
        total[dir] = sc_total(ctrs[dir], s2_tage_meta[slot].ctr);
      end
      s2_meta[slot] = ctrs[s2_tage_meta[slot].tage_taken];
      chosen = total[s2_tage_meta[slot].tage_taken];
      s2_sc_taken[slot] = !chosen[SC_SUM_W-1];
      s2_confident[slot] = s2_tage_meta[slot].hit && sc_magnitude(chosen) >= SC_SUM_W'(theta_q);
    end
  end

  // Training: step the counters of a slot that was wrong or not confident
  always_comb begin
    tc_sum = '0;
    for (int unsigned t = 0; t < SC_TABLES; t++) begin
      train_index[t] = sc_index(train_pc, train_hist, t);
      train_write[t].valid = 1'b0;
      train_write[t].index = train_index[t];
      train_write[t].data = '0;
      train_write[t].mask = '0;
    end
    for (int unsigned slot = 0; slot < BR_SLOTS; slot++) begin
      sc_sum_t total;
      logic sc_taken;
      logic wrong;
      logic low;
      logic [$clog2(SC_ROW_BITS)-1:0] position;
      total = sc_total(train_meta[slot], train_tage_meta[slot].ctr);
      sc_taken = !total[SC_SUM_W-1];
      wrong = sc_taken != train_br_taken[slot];
      low = sc_magnitude(total) < SC_SUM_W'(theta_q);
      train_slot[slot] = train_valid && train_br_valid[slot] && train_tage_meta[slot].hit &&
          (wrong || low);
      position =
          $clog2(SC_ROW_BITS)'((2 * slot + 32'(train_tage_meta[slot].tage_taken)) * SC_CTR_W);
      if (train_slot[slot]) begin
        tc_sum = wrong ? tc_sum + TC_ONE : tc_sum - TC_ONE;
        for (int unsigned t = 0; t < SC_TABLES; t++) begin
          train_write[t].valid = 1'b1;
          train_write[t].data[position+:SC_CTR_W] =
              sc_ctr_step(train_meta[slot].ctr[t], train_br_taken[slot]);
          train_write[t].mask[position+:SC_CTR_W] = '1;
        end
      end
    end
  end

  // Writes waiting two cycles, one per table
  for (genvar t = 0; t < SC_TABLES; t++) begin : g_write
    lvf_train_write #(
        .INDEX_W(SC_INDEX_W),
        .DATA_W (SC_ROW_BITS)
    ) u_write_reg (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (train_write[t].valid),
        .in_index (train_write[t].index),
        .in_data  (train_write[t].data),
        .in_mask  (train_write[t].mask),
        .out_valid(write_valid[t]),
        .out_index(write_index[t]),
        .out_data (write_data[t]),
        .out_mask (write_mask[t])
    );

    lvf_train_write #(
        .INDEX_W(SC_INDEX_W),
        .DATA_W (SC_ROW_BITS)
    ) u_late_reg (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (write_valid[t]),
        .in_index (write_index[t]),
        .in_data  (write_data[t]),
        .in_mask  (write_mask[t]),
        .out_valid(late_valid[t]),
        .out_index(late_index[t]),
        .out_data (late_data[t]),
        .out_mask (late_mask[t])
    );
  end

  // Adapt the threshold
  assign tc_next = tc_q + tc_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      theta_q <= SC_THETA_W'(SC_THETA_INIT);
      tc_q    <= '0;
    end else if (tc_next >= TC_HIGH) begin
      if (theta_q != '1) theta_q <= theta_q + 1'b1;
      tc_q <= '0;
    end else if (tc_next <= TC_LOW) begin
      if (theta_q != '0) theta_q <= theta_q - 1'b1;
      tc_q <= '0;
    end else begin
      tc_q <= tc_next;
    end
  end

endmodule
