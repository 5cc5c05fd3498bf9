// Lavenham-FE top level

module lvf_top (
    // Clock, reset and boot
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic [lvf_pkg::XLEN-1:0]                         boot_pc,

    // Delivery
    output logic [lvf_pkg::DELIVER_LANES-1:0]                dlv_valid,
    input  logic                                             dlv_ready,
    output logic [lvf_pkg::DELIVER_LANES-1:0][63:0]          dlv_pc,
    output logic [lvf_pkg::DELIVER_LANES-1:0][31:0]          dlv_inst,
    output logic [lvf_pkg::DELIVER_LANES-1:0][31:0]          dlv_raw,
    output logic [lvf_pkg::DELIVER_LANES-1:0]                dlv_rvc,
    output logic [lvf_pkg::DELIVER_LANES-1:0][1:0]           dlv_fusion,
    output logic [lvf_pkg::DELIVER_LANES-1:0][31:0]          dlv_inst2,
    output logic [lvf_pkg::DELIVER_LANES-1:0][31:0]          dlv_raw2,
    output logic [lvf_pkg::DELIVER_LANES-1:0]                dlv_rvc2,
    output logic [lvf_pkg::DELIVER_LANES-1:0][6:0]           dlv_ftq_ptr,
    output logic [lvf_pkg::DELIVER_LANES-1:0][3:0]           dlv_ftq_offset,
    output logic [lvf_pkg::DELIVER_LANES-1:0]                dlv_exc_valid,
    output logic [lvf_pkg::DELIVER_LANES-1:0][3:0]           dlv_exc_cause,
    output logic [lvf_pkg::DELIVER_LANES-1:0]                dlv_exc_second_half,

    // Redirect
    input  logic                                             rd_valid,
    input  logic                                             rd_kind,
    input  logic [6:0]                                       rd_ftq_ptr,
    input  logic [3:0]                                       rd_ftq_offset,
    input  logic [63:0]                                      rd_target,
    input  logic                                             rd_taken,
    input  logic                                             rd_fence_i,
    input  logic                                             rd_sfence_valid,
    input  logic                                             rd_sfence_addr_valid,
    input  logic                                             rd_sfence_asid_valid,
    input  logic [63:0]                                      rd_sfence_addr,
    input  logic [15:0]                                      rd_sfence_asid,
    input  logic [1:0]                                       rd_priv,
    input  logic [3:0]                                       rd_satp_mode,
    input  logic [15:0]                                      rd_satp_asid,
    input  logic [43:0]                                      rd_satp_ppn,
    input  logic [lvf_pkg::PMP_ENTRIES-1:0][7:0]             rd_pmpcfg,
    input  logic [lvf_pkg::PMP_ENTRIES-1:0][53:0]            rd_pmpaddr,

    // Commit
    input  logic [lvf_pkg::COMMIT_LANES-1:0]                 cm_valid,
    input  logic [lvf_pkg::COMMIT_LANES-1:0][6:0]            cm_ftq_ptr,
    input  logic [lvf_pkg::COMMIT_LANES-1:0][3:0]            cm_ftq_offset,

    // PC read
    input  logic [lvf_pkg::PC_READ_PORTS-1:0][5:0]           pcr_ftq_idx,
    output logic [lvf_pkg::PC_READ_PORTS-1:0][63:0]          pcr_start_pc,
    output logic [lvf_pkg::PC_READ_PORTS-1:0]                pcr_taken_valid,
    output logic [lvf_pkg::PC_READ_PORTS-1:0][3:0]           pcr_taken_offset,
    output logic [lvf_pkg::PC_READ_PORTS-1:0][63:0]          pcr_next_pc,

    // Page walker
    output logic                                             ptw_req_valid,
    input  logic                                             ptw_req_ready,
    output logic                                             ptw_req_id,
    output logic [35:0]                                      ptw_req_vpn,
    output logic [3:0]                                       ptw_req_mode,
    output logic [15:0]                                      ptw_req_asid,
    output logic [43:0]                                      ptw_req_root_ppn,
    input  logic                                             ptw_resp_valid,
    input  logic                                             ptw_resp_id,
    input  logic [35:0]                                      ptw_resp_ppn,
    input  logic [1:0]                                       ptw_resp_level,
    input  logic                                             ptw_resp_x,
    input  logic                                             ptw_resp_u,
    input  logic                                             ptw_resp_g,
    input  logic [1:0]                                       ptw_resp_fault,

    // AXI4 read master
    output logic                                             axi_arvalid,
    input  logic                                             axi_arready,
    output logic [1:0]                                       axi_arid,
    output logic [47:0]                                      axi_araddr,
    output logic [7:0]                                       axi_arlen,
    output logic [2:0]                                       axi_arsize,
    output logic [1:0]                                       axi_arburst,
    output logic [3:0]                                       axi_arcache,
    output logic [2:0]                                       axi_arprot,
    input  logic                                             axi_rvalid,
    output logic                                             axi_rready,
    input  logic [1:0]                                       axi_rid,
    input  logic [255:0]                                     axi_rdata,
    input  logic [1:0]                                       axi_rresp,
    input  logic                                             axi_rlast,

    // APB registers
    input  logic                                             apb_psel,
    input  logic                                             apb_penable,
    input  logic                                             apb_pwrite,
    input  logic [11:0]                                      apb_paddr,
    input  logic [31:0]                                      apb_pwdata,
    input  logic [3:0]                                       apb_pstrb,
    output logic [31:0]                                      apb_prdata,
    output logic                                             apb_pready,
    output logic                                             apb_pslverr
);

  import lvf_pkg::*;

endmodule
