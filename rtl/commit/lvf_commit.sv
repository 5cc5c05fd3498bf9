// Commit and predictor update

module lvf_commit (
    input logic                    clk,
    input logic                    rst_n,
          lvf_ftq_commit_if.commit ftq,
          lvf_bpu_update_if.commit bpu
);

  import lvf_pkg::*;
  import lvf_commit_pkg::*;

  head_block_t          head_in;
  head_block_t          head_q;
  logic                 head_valid_q;
  logic                 head_ready;
  logic                 head_load;

  decoded_block_t       decoded_in;
  decoded_block_t       decoded_q;
  logic                 decoded_valid_q;
  logic                 decoded_ready;

  update_packet_t       packet_in;
  update_packet_t       packet_q;
  logic                 packet_valid_q;
  logic                 packet_ready;

  ftb_entry_t           new_entry;
  logic                 ftb_write;
  logic           [1:0] br_valid;
  logic           [1:0] br_taken;

  // Advance each stage when the next one is free or moving
  assign packet_ready     = !packet_valid_q || bpu.ready;
  assign decoded_ready    = !decoded_valid_q || packet_ready;
  assign head_ready       = !head_valid_q || decoded_ready;

  // Take blocks with ops into the pipeline and drop empty ones at once
  assign head_load        = ftq.head_valid && ftq.head_has_ops && head_ready;
  assign ftq.head_consume = ftq.head_valid && (!ftq.head_has_ops || head_ready);

  // Capture the head
  always_comb begin
    head_in.pred            = ftq.head_pred;
    head_in.ftb_hit         = ftq.head_ftb_hit;
    head_in.ftb_entry       = ftq.head_ftb_entry;
    head_in.meta            = ftq.head_meta;
    head_in.snapshot        = ftq.head_snapshot;
    head_in.pd              = ftq.head_pd;
    head_in.false_hit       = ftq.head_false_hit;
    head_in.mispredict      = ftq.head_mispredict;
    head_in.resolved        = ftq.head_resolved;
    head_in.resolved_taken  = ftq.head_resolved_taken;
    head_in.resolved_offset = ftq.head_resolved_offset;
    head_in.resolved_target = ftq.head_resolved_target;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (head_ready) begin
      head_valid_q <= head_load;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_q <= head_in;
    end
  end

  // Decode the block
  lvf_commit_decode u_decode (
      .head   (head_q),
      .decoded(decoded_in)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoded_valid_q <= 1'b0;
    end else if (decoded_ready) begin
      decoded_valid_q <= head_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (head_valid_q && decoded_ready) begin
      decoded_q <= decoded_in;
    end
  end

  // Build the entry
  lvf_ftb_entry_gen u_entry_gen (
      .block    (decoded_q.build),
      .new_entry(new_entry),
      .ftb_write(ftb_write),
      .br_valid (br_valid),
      .br_taken (br_taken)
  );

  always_comb begin
    packet_in.start_pc    = decoded_q.pred.start_pc;
    packet_in.snapshot    = decoded_q.snapshot;
    packet_in.meta        = decoded_q.meta;
    packet_in.old_hit     = decoded_q.build.old_hit;
    packet_in.old_entry   = decoded_q.old_entry;
    packet_in.ftb_write   = ftb_write;
    packet_in.new_entry   = new_entry;
    packet_in.br_valid    = br_valid;
    packet_in.br_taken    = br_taken;
    packet_in.cfi_valid   = decoded_q.build.cfi.valid;
    packet_in.cfi_taken   = decoded_q.build.cfi.taken;
    packet_in.cfi_offset  = decoded_q.build.cfi.offset;
    packet_in.cfi_kind    = decoded_q.build.cfi.kind;
    packet_in.cfi_is_call = decoded_q.build.cfi.is_call;
    packet_in.cfi_is_ret  = decoded_q.build.cfi.is_ret;
    packet_in.cfi_is_rvc  = decoded_q.build.cfi.is_rvc;
    packet_in.cfi_target  = decoded_q.build.cfi.target;
    packet_in.mispredict  = decoded_q.mispredict;
    packet_in.false_hit   = decoded_q.build.false_hit;
    packet_in.pred        = decoded_q.pred;
  end

  // Hold the packet until the BPU takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_valid_q <= 1'b0;
    end else if (packet_ready) begin
      packet_valid_q <= decoded_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (decoded_valid_q && packet_ready) begin
      packet_q <= packet_in;
    end
  end

  // Drive the update port
  assign bpu.valid       = packet_valid_q;
  assign bpu.start_pc    = packet_q.start_pc;
  assign bpu.snapshot    = packet_q.snapshot;
  assign bpu.meta        = packet_q.meta;
  assign bpu.old_hit     = packet_q.old_hit;
  assign bpu.old_entry   = packet_q.old_entry;
  assign bpu.ftb_write   = packet_q.ftb_write;
  assign bpu.new_entry   = packet_q.new_entry;
  assign bpu.br_valid    = packet_q.br_valid;
  assign bpu.br_taken    = packet_q.br_taken;
  assign bpu.cfi_valid   = packet_q.cfi_valid;
  assign bpu.cfi_taken   = packet_q.cfi_taken;
  assign bpu.cfi_offset  = packet_q.cfi_offset;
  assign bpu.cfi_kind    = packet_q.cfi_kind;
  assign bpu.cfi_is_call = packet_q.cfi_is_call;
  assign bpu.cfi_is_ret  = packet_q.cfi_is_ret;
  assign bpu.cfi_is_rvc  = packet_q.cfi_is_rvc;
  assign bpu.cfi_target  = packet_q.cfi_target;
  assign bpu.mispredict  = packet_q.mispredict;
  assign bpu.false_hit   = packet_q.false_hit;
  assign bpu.pred        = packet_q.pred;

endmodule
