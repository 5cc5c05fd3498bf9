// Lavenham-FE top level

module lvf_top (
    // Clock, reset and boot
    input logic                     clk,
    input logic                     rst_n,
    // Internal PCs hold 50 bits and boot_pc must be sign-extended from bit
    // 49, so its upper bits are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [lvf_pkg::XLEN-1:0] boot_pc,
    /* verilator lint_on UNUSEDSIGNAL */

    // Delivery
    output logic [lvf_pkg::DELIVER_LANES-1:0]       dlv_valid,
    input  logic                                    dlv_ready,
    output logic [lvf_pkg::DELIVER_LANES-1:0][63:0] dlv_pc,
    output logic [lvf_pkg::DELIVER_LANES-1:0][31:0] dlv_inst,
    output logic [lvf_pkg::DELIVER_LANES-1:0][31:0] dlv_raw,
    output logic [lvf_pkg::DELIVER_LANES-1:0]       dlv_rvc,
    output logic [lvf_pkg::DELIVER_LANES-1:0][ 1:0] dlv_fusion,
    output logic [lvf_pkg::DELIVER_LANES-1:0][31:0] dlv_inst2,
    output logic [lvf_pkg::DELIVER_LANES-1:0][31:0] dlv_raw2,
    output logic [lvf_pkg::DELIVER_LANES-1:0]       dlv_rvc2,
    output logic [lvf_pkg::DELIVER_LANES-1:0][ 6:0] dlv_ftq_ptr,
    output logic [lvf_pkg::DELIVER_LANES-1:0][ 3:0] dlv_ftq_offset,
    output logic [lvf_pkg::DELIVER_LANES-1:0]       dlv_exc_valid,
    output logic [lvf_pkg::DELIVER_LANES-1:0][ 3:0] dlv_exc_cause,
    output logic [lvf_pkg::DELIVER_LANES-1:0]       dlv_exc_second_half,

    // Redirect
    input logic                                  rd_valid,
    input logic                                  rd_kind,
    input logic [                     6:0]       rd_ftq_ptr,
    input logic [                     3:0]       rd_ftq_offset,
    input logic [                    63:0]       rd_target,
    input logic                                  rd_taken,
    input logic                                  rd_fence_i,
    input logic                                  rd_sfence_valid,
    input logic                                  rd_sfence_addr_valid,
    input logic                                  rd_sfence_asid_valid,
    input logic [                    63:0]       rd_sfence_addr,
    input logic [                    15:0]       rd_sfence_asid,
    input logic [                     1:0]       rd_priv,
    input logic [                     3:0]       rd_satp_mode,
    input logic [                    15:0]       rd_satp_asid,
    input logic [                    43:0]       rd_satp_ppn,
    input logic [lvf_pkg::PMP_ENTRIES-1:0][ 7:0] rd_pmpcfg,
    input logic [lvf_pkg::PMP_ENTRIES-1:0][53:0] rd_pmpaddr,

    // Commit
    input logic [lvf_pkg::COMMIT_LANES-1:0]      cm_valid,
    input logic [lvf_pkg::COMMIT_LANES-1:0][6:0] cm_ftq_ptr,
    input logic [lvf_pkg::COMMIT_LANES-1:0][3:0] cm_ftq_offset,

    // PC read
    input  logic [lvf_pkg::PC_READ_PORTS-1:0][ 5:0] pcr_ftq_idx,
    output logic [lvf_pkg::PC_READ_PORTS-1:0][63:0] pcr_start_pc,
    output logic [lvf_pkg::PC_READ_PORTS-1:0]       pcr_taken_valid,
    output logic [lvf_pkg::PC_READ_PORTS-1:0][ 3:0] pcr_taken_offset,
    output logic [lvf_pkg::PC_READ_PORTS-1:0][63:0] pcr_next_pc,

    // Page walker
    output logic        ptw_req_valid,
    input  logic        ptw_req_ready,
    output logic        ptw_req_id,
    output logic [35:0] ptw_req_vpn,
    output logic [ 3:0] ptw_req_mode,
    output logic [15:0] ptw_req_asid,
    output logic [43:0] ptw_req_root_ppn,
    input  logic        ptw_resp_valid,
    input  logic        ptw_resp_id,
    input  logic [35:0] ptw_resp_ppn,
    input  logic [ 1:0] ptw_resp_level,
    input  logic        ptw_resp_x,
    input  logic        ptw_resp_u,
    input  logic        ptw_resp_g,
    input  logic [ 1:0] ptw_resp_fault,

    // AXI4 read master
    output logic         axi_arvalid,
    input  logic         axi_arready,
    output logic [  1:0] axi_arid,
    output logic [ 47:0] axi_araddr,
    output logic [  7:0] axi_arlen,
    output logic [  2:0] axi_arsize,
    output logic [  1:0] axi_arburst,
    output logic [  3:0] axi_arcache,
    output logic [  2:0] axi_arprot,
    input  logic         axi_rvalid,
    output logic         axi_rready,
    input  logic [  1:0] axi_rid,
    input  logic [255:0] axi_rdata,
    input  logic [  1:0] axi_rresp,
    input  logic         axi_rlast,

    // APB registers
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr
);

  import lvf_pkg::*;

  // Redirect as one bundle
  be_redirect_t be_redirect;

  always_comb begin
    be_redirect                   = '0;
    be_redirect.valid             = rd_valid;
    be_redirect.kind              = redirect_kind_e'(rd_kind);
    be_redirect.ptr               = ftq_ptr_t'(rd_ftq_ptr);
    be_redirect.offset            = rd_ftq_offset;
    be_redirect.target            = rd_target;
    be_redirect.taken             = rd_taken;
    be_redirect.fence_i           = rd_fence_i;
    be_redirect.sfence.valid      = rd_sfence_valid;
    be_redirect.sfence.addr_valid = rd_sfence_addr_valid;
    be_redirect.sfence.asid_valid = rd_sfence_asid_valid;
    be_redirect.sfence.addr       = rd_sfence_addr;
    be_redirect.sfence.asid       = rd_sfence_asid;
    be_redirect.ctx.priv          = priv_e'(rd_priv);
    be_redirect.ctx.satp_mode     = satp_mode_e'(rd_satp_mode);
    be_redirect.ctx.satp_asid     = rd_satp_asid;
    be_redirect.ctx.satp_ppn      = rd_satp_ppn;
    be_redirect.ctx.pmpcfg        = rd_pmpcfg;
    be_redirect.ctx.pmpaddr       = rd_pmpaddr;
  end

  // Unit interfaces
  lvf_bpu_ftq_if bpu_ftq ();
  lvf_bpu_update_if bpu_update ();
  lvf_ftq_commit_if ftq_commit ();
  lvf_ftq_ifu_if ftq_ifu ();
  lvf_fetch_mem_if fetch_mem ();
  lvf_ifu_ibuf_if ifu_ibuf ();

  cfg_enable_t cfg;
  logic        bpu_init_done;
  logic        mem_init_done;
  logic        init_done;
  uop_events_t uop_events;
  mem_events_t mem_events;

  assign init_done = bpu_init_done & mem_init_done;

  lvf_perf_pkg::top_events_t top_events;

  // Registers
  lvf_regs u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .cfg        (cfg),
      .init_done  (init_done),
      .top_events (top_events),
      .mem_events (mem_events),
      .uop_events (uop_events)
  );

  // Prediction
  lvf_bpu u_bpu (
      .clk      (clk),
      .rst_n    (rst_n),
      .boot_pc  (boot_pc[VADDR_W-1:0]),
      .start    (init_done),
      .init_done(bpu_init_done),
      .cfg      (cfg),
      .ftq      (bpu_ftq.bpu),
      .update   (bpu_update.bpu)
  );

  // Fetch target queue
  vaddr_t [PC_READ_PORTS-1:0] pcr_start_pc_int;
  vaddr_t [PC_READ_PORTS-1:0] pcr_next_pc_int;
  ftq_ptr_t [COMMIT_LANES-1:0] cm_ptr;
  logic pf_req_valid;
  logic pf_req_ready;
  ftq_ptr_t pf_req_ptr;
  vaddr_t pf_req_start_pc;

  for (genvar lane = 0; lane < COMMIT_LANES; lane++) begin : g_commit_lane
    assign cm_ptr[lane] = ftq_ptr_t'(cm_ftq_ptr[lane]);
  end

  lvf_ftq u_ftq (
      .clk             (clk),
      .rst_n           (rst_n),
      .bpu             (bpu_ftq.ftq),
      .ifu             (ftq_ifu.ftq),
      .commit          (ftq_commit.ftq),
      .be_redirect     (be_redirect),
      .cm_valid        (cm_valid),
      .cm_ptr          (cm_ptr),
      .cm_offset       (cm_ftq_offset),
      .pcr_idx         (pcr_ftq_idx),
      .pcr_start_pc    (pcr_start_pc_int),
      .pcr_taken_valid (pcr_taken_valid),
      .pcr_taken_offset(pcr_taken_offset),
      .pcr_next_pc     (pcr_next_pc_int),
      .pf_req_valid    (pf_req_valid),
      .pf_req_ready    (pf_req_ready),
      .pf_req_ptr      (pf_req_ptr),
      .pf_req_start_pc (pf_req_start_pc)
  );

  for (genvar port = 0; port < PC_READ_PORTS; port++) begin : g_pc_read
    assign pcr_start_pc[port] = pc_to_port(pcr_start_pc_int[port]);
    assign pcr_next_pc[port]  = pc_to_port(pcr_next_pc_int[port]);
  end

  // Commit and training
  lvf_commit u_commit (
      .clk  (clk),
      .rst_n(rst_n),
      .ftq  (ftq_commit.commit),
      .bpu  (bpu_update.commit)
  );

  // Memory side
  lvf_fetch_mem u_fetch_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (mem_init_done),
      .cfg             (cfg),
      .be_redirect     (be_redirect),
      .ifu             (fetch_mem.mem),
      .events          (mem_events),
      .pf_req_valid    (pf_req_valid),
      .pf_req_ready    (pf_req_ready),
      .pf_req_ptr      (pf_req_ptr),
      .pf_req_start_pc (pf_req_start_pc),
      .ptw_req_valid   (ptw_req_valid),
      .ptw_req_ready   (ptw_req_ready),
      .ptw_req_id      (ptw_req_id),
      .ptw_req_vpn     (ptw_req_vpn),
      .ptw_req_mode    (ptw_req_mode),
      .ptw_req_asid    (ptw_req_asid),
      .ptw_req_root_ppn(ptw_req_root_ppn),
      .ptw_resp_valid  (ptw_resp_valid),
      .ptw_resp_id     (ptw_resp_id),
      .ptw_resp_ppn    (ptw_resp_ppn),
      .ptw_resp_level  (ptw_resp_level),
      .ptw_resp_x      (ptw_resp_x),
      .ptw_resp_u      (ptw_resp_u),
      .ptw_resp_g      (ptw_resp_g),
      .ptw_resp_fault  (ptw_resp_fault),
      .axi_arvalid     (axi_arvalid),
      .axi_arready     (axi_arready),
      .axi_arid        (axi_arid),
      .axi_araddr      (axi_araddr),
      .axi_arlen       (axi_arlen),
      .axi_arsize      (axi_arsize),
      .axi_arburst     (axi_arburst),
      .axi_arcache     (axi_arcache),
      .axi_arprot      (axi_arprot),
      .axi_rvalid      (axi_rvalid),
      .axi_rready      (axi_rready),
      .axi_rid         (axi_rid),
      .axi_rdata       (axi_rdata),
      .axi_rresp       (axi_rresp),
      .axi_rlast       (axi_rlast)
  );

  // Fetch pipeline
  lvf_ifu u_ifu (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .be_redirect(be_redirect),
      .s3_valid   (bpu_ftq.s3_valid),
      .s3_ptr     (bpu_ftq.s3_ptr),
      .s3_pred    (bpu_ftq.s3_pred),
      .ftq        (ftq_ifu.ifu),
      .mem        (fetch_mem.ifu),
      .ibuf       (ifu_ibuf.ifu),
      .uop_events (uop_events)
  );

  // Instruction buffer and delivery
  fe_op_t [DELIVER_LANES-1:0] dlv_op;

  lvf_ibuf u_ibuf (
      .clk            (clk),
      .rst_n          (rst_n),
      .ifu            (ifu_ibuf.ibuf),
      .flush          (ftq_ifu.flush),
      .redirect_target(rd_target),
      .dlv_valid      (dlv_valid),
      .dlv_ready      (dlv_ready),
      .dlv_op         (dlv_op),
      .dlv_pc         (dlv_pc)
  );

  // Tap the counter events
  logic delivery_transfer;
  logic override_taken;
  logic s3_override_taken;
  logic backend_taken;
  logic ifu_redirect_taken;

  assign delivery_transfer = dlv_valid[0] && dlv_ready;

  // An override flush carries the winning stage's pointer. When s2 wins
  // while s3 also flags an override, s3's entry is not live and so differs
  // from s2's, which lets the pointer compare tell the stages apart.
  assign override_taken = ftq_ifu.flush.valid && !ftq_ifu.flush.backend;
  assign s3_override_taken = override_taken && bpu_ftq.s3_valid && bpu_ftq.s3_override &&
      (ftq_ifu.flush.ptr == bpu_ftq.s3_ptr);

  // The BPU kill marks every taken redirect, and the back-end flush the taken
  // back-end ones
  assign backend_taken = ftq_ifu.flush.valid && ftq_ifu.flush.backend;
  assign ifu_redirect_taken = bpu_ftq.kill && !backend_taken;

  always_comb begin
    top_events = '0;
    top_events.delivered = dlv_valid & {DELIVER_LANES{delivery_transfer}};
    top_events.backend_stall = dlv_valid[0] && !dlv_ready;
    top_events.empty = dlv_ready && !dlv_valid[0];
    top_events.block = bpu_ftq.enq_valid && bpu_ftq.enq_ready && !bpu_ftq.kill &&
        !ftq_ifu.flush.valid;
    top_events.s2_override = override_taken && !s3_override_taken;
    top_events.s3_override = s3_override_taken;
    top_events.mispredict = rd_valid && (rd_kind == REDIRECT_MISPREDICT);
    top_events.flush = rd_valid && (rd_kind == REDIRECT_FLUSH);
    for (int reason = 0; reason < lvf_perf_pkg::IFU_REASONS; reason++) begin
      top_events.ifu_redirect[reason] = ifu_redirect_taken &&
          (ftq_ifu.wb_reason == ifu_redirect_e'(reason));
    end
  end

  for (genvar lane = 0; lane < DELIVER_LANES; lane++) begin : g_delivery_lane
    assign dlv_inst[lane]            = dlv_op[lane].inst;
    assign dlv_raw[lane]             = dlv_op[lane].raw;
    assign dlv_rvc[lane]             = dlv_op[lane].is_rvc;
    assign dlv_fusion[lane]          = dlv_op[lane].fusion;
    assign dlv_inst2[lane]           = dlv_op[lane].inst2;
    assign dlv_raw2[lane]            = dlv_op[lane].raw2;
    assign dlv_rvc2[lane]            = dlv_op[lane].is_rvc2;
    assign dlv_ftq_ptr[lane]         = dlv_op[lane].ftq_ptr;
    assign dlv_ftq_offset[lane]      = dlv_op[lane].ftq_offset;
    assign dlv_exc_valid[lane]       = dlv_op[lane].exc_valid;
    assign dlv_exc_cause[lane]       = dlv_op[lane].exc_cause;
    assign dlv_exc_second_half[lane] = dlv_op[lane].exc_second_half;
  end

endmodule
