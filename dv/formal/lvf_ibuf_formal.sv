// Instruction buffer proof harness

module lvf_ibuf_formal
  import lvf_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              enq_valid,
    input logic [IFU_OPS_MAX-1:0]            enq_mask,
    input logic [IFU_OPS_MAX-1:0][      6:0] enq_number,
    input logic                              dlv_hold,
    input logic                              dlv_ready,
    input logic                              flush_valid,
    input logic                              flush_backend
);

  lvf_ifu_ibuf_if ibuf ();

  // Drive the ops with nothing but their numbers, so that the proof keeps
  // seven bits of each entry. The checker sets the numbering rule.
  fe_op_t [IFU_OPS_MAX-1:0] enq_ops;

  always_comb begin
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      enq_ops[i]          = '0;
      enq_ops[i].raw[6:0] = enq_number[i];
    end
  end

  assign ibuf.enq_valid = enq_valid;
  assign ibuf.enq_mask  = enq_mask;
  assign ibuf.enq_ops   = enq_ops;
  assign ibuf.dlv_hold  = dlv_hold;

  fetch_flush_t flush;

  always_comb begin
    flush         = '0;
    flush.valid   = flush_valid;
    flush.backend = flush_backend;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  lvf_ibuf u_ibuf (
      .clk            (clk),
      .rst_n          (rst_n),
      .ifu            (ibuf),
      .flush          (flush),
      .redirect_target('0),
      .dlv_valid      (),
      .dlv_ready      (dlv_ready),
      .dlv_op         (),
      .dlv_pc         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Start every trace in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

endmodule
