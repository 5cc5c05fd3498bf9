// IFU and FTQ joined for equivalence proofs

module lvf_ifu_ftq_pair
  import lvf_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  cfg_enable_t                              cfg,
    input  be_redirect_t                             be_redirect,
    input  logic         [ COMMIT_LANES-1:0]         cm_valid,
    input  ftq_ptr_t     [ COMMIT_LANES-1:0]         cm_ptr,
    input  offset_t      [ COMMIT_LANES-1:0]         cm_offset,
    input  logic         [PC_READ_PORTS-1:0][FTQ_IDX_W-1:0] pcr_idx,
    output vaddr_t       [PC_READ_PORTS-1:0]         pcr_start_pc,
    output logic         [PC_READ_PORTS-1:0]         pcr_taken_valid,
    output offset_t      [PC_READ_PORTS-1:0]         pcr_taken_offset,
    output vaddr_t       [PC_READ_PORTS-1:0]         pcr_next_pc,
    output logic                                     pf_req_valid,
    input  logic                                     pf_req_ready,
    output ftq_ptr_t                                 pf_req_ptr,
    output vaddr_t                                   pf_req_start_pc,
    output fetch_flush_t                             flush,
           lvf_bpu_ftq_if.ftq                        bpu,
           lvf_ftq_commit_if.ftq                     commit,
           lvf_fetch_mem_if.ifu                      mem,
           lvf_ifu_ibuf_if.ifu                       ibuf
);

  lvf_ftq_ifu_if ftq_ifu ();

  assign flush = ftq_ifu.flush;

  lvf_ftq u_ftq (
      .clk             (clk),
      .rst_n           (rst_n),
      .bpu             (bpu),
      .ifu             (ftq_ifu.ftq),
      .commit          (commit),
      .be_redirect     (be_redirect),
      .cm_valid        (cm_valid),
      .cm_ptr          (cm_ptr),
      .cm_offset       (cm_offset),
      .pcr_idx         (pcr_idx),
      .pcr_start_pc    (pcr_start_pc),
      .pcr_taken_valid (pcr_taken_valid),
      .pcr_taken_offset(pcr_taken_offset),
      .pcr_next_pc     (pcr_next_pc),
      .pf_req_valid    (pf_req_valid),
      .pf_req_ready    (pf_req_ready),
      .pf_req_ptr      (pf_req_ptr),
      .pf_req_start_pc (pf_req_start_pc)
  );

  lvf_ifu u_ifu (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .ftq  (ftq_ifu.ifu),
      .mem  (mem),
      .ibuf (ibuf)
  );

endmodule
