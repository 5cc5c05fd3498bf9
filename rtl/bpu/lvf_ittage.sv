// Indirect target predictor

module lvf_ittage
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
  import lvf_ittage_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Array clear walk
    input logic                  init_valid,
    input logic [INIT_ROW_W-1:0] init_row,

    // s1 lookup, answered at s3
    input  logic                               s1_valid,
    input  vaddr_t                             s1_pc,
    input  folded_hist_t                       s1_hist,
    input  logic             [PATH_HIST_W-1:0] s1_path,
    output ittage_provider_t                   s3_provider,

    // Training for a committed indirect jump
    input logic                           train_valid,
    input vaddr_t                         train_pc,
    input folded_hist_t                   train_hist,
    input logic         [PATH_HIST_W-1:0] train_path,
    input vaddr_t                         train_target,
    input logic                           train_mispredict,
    input logic                           train_base_right,
    input ittage_meta_t                   train_meta
);

  localparam int unsigned T = ITTAGE_TABLES;

  // Lookup
  ittage_index_t    [             T-1:0] s1_index;
  ittage_tag_t      [             T-1:0] s1_tag;
  ittage_tag_t      [             T-1:0] s2_tag_q;
  ittage_entry_t    [             T-1:0] s2_entry;
  logic             [             T-1:0] s2_hit;
  ittage_provider_t                      s2_provider;
  ittage_provider_t                      s3_provider_q;

  // Training
  ittage_index_t    [             T-1:0] train_index;
  ittage_tag_t      [             T-1:0] train_tag;
  logic             [             T-1:0] train_above;
  logic             [             T-1:0] train_free;
  logic             [             T-1:0] train_alloc;
  logic             [             T-1:0] train_update;
  logic             [             T-1:0] useful_set;
  logic             [             T-1:0] useful_clear;
  logic                                  train_right;
  logic                                  alloc_wanted;
  ittage_entry_t                         updated;
  ittage_entry_t                         allocated;

  // Tables
  logic             [             T-1:0] write_valid;
  ittage_index_t    [             T-1:0] write_index;
  ittage_entry_t    [             T-1:0] write_data;
  logic             [ITTAGE_ENTRIES-1:0] useful_q      [T];

  // Hash the s1 block
  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      s1_index[t] = ittage_index(t, s1_pc, s1_hist, s1_path);
      s1_tag[t]   = ittage_tag(t, s1_pc, s1_hist);
    end
  end

  always_ff @(posedge clk) begin
    s2_tag_q <= s1_tag;
  end

  for (genvar t = 0; t < T; t++) begin : g_table
    lvf_sram_1r1w #(
        .DEPTH(ITTAGE_ENTRIES),
        .WIDTH(ITTAGE_ENTRY_W)
    ) u_sram (
        .clk  (clk),
        .ren  (s1_valid),
        .raddr(s1_index[t]),
        .rdata(s2_entry[t]),
        .wen  (write_valid[t]),
        .waddr(write_index[t]),
        .wdata(write_data[t]),
        .wmask('1)
    );
  end

  // Compare tags and take the longest history that hits
  always_comb begin
    s2_provider = '0;
    for (int unsigned t = 0; t < T; t++) begin
      s2_hit[t] = s2_entry[t].valid && s2_entry[t].tag == s2_tag_q[t];
    end
    for (int unsigned t = 0; t < T; t++) begin
      if (s2_hit[t]) begin
        s2_provider.table_id = ITTAGE_TABLE_W'(t + 1);
        s2_provider.ctr      = s2_entry[t].ctr;
        s2_provider.target   = s2_entry[t].target;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_provider_q <= '0;
    end else begin
      s3_provider_q <= s2_provider;
    end
  end

  assign s3_provider = s3_provider_q;

  // Hash the trained block as its lookup did
  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      train_index[t] = ittage_index(t, train_pc, train_hist, train_path);
      train_tag[t]   = ittage_tag(t, train_pc, train_hist);
    end
  end

  // Update the provider
  assign train_right = train_meta.target == train_target[VADDR_W-1:1];

  always_comb begin
    updated        = '0;
    updated.valid  = 1'b1;
    updated.ctr    = train_meta.ctr;
    updated.target = train_meta.target;
    if (train_right) begin
      if (train_meta.ctr != 2'b11) updated.ctr = train_meta.ctr + 2'b01;
    end else if (train_meta.ctr != 2'b00) begin
      updated.ctr = train_meta.ctr - 2'b01;
    end else begin
      updated.target = train_target[VADDR_W-1:1];
    end
  end

  // Allocate above the provider in the lowest table whose entry is not useful
  assign alloc_wanted = train_mispredict && train_meta.table_id != ITTAGE_TABLE_W'(T);

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      train_above[t]  = ITTAGE_TABLE_W'(t + 1) > train_meta.table_id;
      train_free[t]   = train_above[t] && !useful_q[t][train_index[t]];
      train_update[t] = train_valid && train_meta.table_id == ITTAGE_TABLE_W'(t + 1);
    end
    train_alloc = '0;
    for (int t = T - 1; t >= 0; t--) begin
      if (train_free[t]) train_alloc = T'(1) << t;
    end
    train_alloc = (train_valid && alloc_wanted) ? train_alloc : '0;
  end

  always_comb begin
    allocated        = '0;
    allocated.valid  = 1'b1;
    allocated.target = train_target[VADDR_W-1:1];
  end

  // Select each table's write
  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      write_valid[t] = init_valid || train_update[t] || train_alloc[t];
      write_index[t] = init_valid ? ittage_index_t'(init_row) : train_index[t];
      if (init_valid) begin
        write_data[t] = '0;
      end else if (train_update[t]) begin
        write_data[t]     = updated;
        write_data[t].tag = train_tag[t];
      end else begin
        write_data[t]     = allocated;
        write_data[t].tag = train_tag[t];
      end
    end
  end

  // Useful bits
  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      useful_set[t] = train_update[t] && train_right && !train_base_right;
      useful_clear[t] = (train_update[t] && !train_right) || train_alloc[t] ||
          (train_valid && alloc_wanted && train_free == '0 && train_above[t]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned t = 0; t < T; t++) begin
        useful_q[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < T; t++) begin
        if (useful_set[t]) begin
          useful_q[t][train_index[t]] <= 1'b1;
        end else if (useful_clear[t]) begin
          useful_q[t][train_index[t]] <= 1'b0;
        end
      end
    end
  end

  // Only the target field of the meta is compared with the target.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_meta;
  assign unused_meta = ^{train_meta.used, train_target[0]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
