// IFU cover points

module lvf_cover_ifu
  import lvf_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     enq_fire,
    input logic   [IFU_OPS_MAX-1:0] enq_mask,
    input fe_op_t [IFU_OPS_MAX-1:0] enq_ops,
    input logic                     from_uop
);

  default clocking @(posedge clk);
  endclocking

  // Kinds of fused pairs and faults among the ops written this cycle
  logic [3:0] fused;
  logic       split_fault;

  always_comb begin
    fused = '0;
    split_fault = 1'b0;
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      if (enq_fire && enq_mask[i]) begin
        fused[enq_ops[i].fusion] = 1'b1;
        if (enq_ops[i].exc_valid && enq_ops[i].exc_second_half &&
            enq_ops[i].exc_cause == EXC_INST_PAGE) begin
          split_fault = 1'b1;
        end
      end
    end
  end

  // Each fusion kind from the cache path and from the micro-op path
  fuse_lui_addi_cache :
  cover property (rst_n && !from_uop && fused[FUSE_LUI_ADDI]);
  fuse_auipc_jalr_cache :
  cover property (rst_n && !from_uop && fused[FUSE_AUIPC_JALR]);
  fuse_slli_srli_cache :
  cover property (rst_n && !from_uop && fused[FUSE_SLLI_SRLI]);
  fuse_lui_addi_uop :
  cover property (rst_n && from_uop && fused[FUSE_LUI_ADDI]);
  fuse_auipc_jalr_uop :
  cover property (rst_n && from_uop && fused[FUSE_AUIPC_JALR]);
  fuse_slli_srli_uop :
  cover property (rst_n && from_uop && fused[FUSE_SLLI_SRLI]);

  // A 32-bit instruction across a page whose second half faults
  split_page_fault :
  cover property (rst_n && split_fault);

endmodule
