// Reset from unknown state

module lvf_reset_x_tb;
  timeunit 1ns;
  timeprecision 1ps;

  import lvf_pkg::*;

  localparam time HalfPeriod = 1500ps;
  localparam int ResetCycles = 4;

  logic clk = 0;
  logic rst_n;

  always #HalfPeriod clk = ~clk;

  // Idle peers
  logic [XLEN-1:0] boot_pc = 64'h8000_0000;
  logic dlv_ready = 1'b1;
  logic rd_valid = 1'b0, rd_kind = 1'b0, rd_taken = 1'b0, rd_fence_i = 1'b0;
  logic [6:0] rd_ftq_ptr = '0;
  logic [3:0] rd_ftq_offset = '0;
  logic [63:0] rd_target = '0;
  logic rd_sfence_valid = 1'b0, rd_sfence_addr_valid = 1'b0, rd_sfence_asid_valid = 1'b0;
  logic [63:0] rd_sfence_addr = '0;
  logic [15:0] rd_sfence_asid = '0;
  logic [1:0] rd_priv = 2'd3;
  logic [3:0] rd_satp_mode = '0;
  logic [15:0] rd_satp_asid = '0;
  logic [43:0] rd_satp_ppn = '0;
  logic [PMP_ENTRIES-1:0][7:0] rd_pmpcfg = '0;
  logic [PMP_ENTRIES-1:0][53:0] rd_pmpaddr = '0;
  logic [COMMIT_LANES-1:0] cm_valid = '0;
  logic [COMMIT_LANES-1:0][6:0] cm_ftq_ptr = '0;
  logic [COMMIT_LANES-1:0][3:0] cm_ftq_offset = '0;
  logic [PC_READ_PORTS-1:0][5:0] pcr_ftq_idx = '0;
  logic ptw_req_ready = 1'b0, ptw_resp_valid = 1'b0, ptw_resp_id = 1'b0;
  logic [35:0] ptw_resp_ppn = '0;
  logic [1:0] ptw_resp_level = '0, ptw_resp_fault = '0;
  logic ptw_resp_x = 1'b0, ptw_resp_u = 1'b0, ptw_resp_g = 1'b0;
  logic axi_arready = 1'b0, axi_rvalid = 1'b0, axi_rlast = 1'b0;
  logic [1:0] axi_rid = '0, axi_rresp = '0;
  logic [255:0] axi_rdata = '0;
  logic apb_psel = 1'b0, apb_penable = 1'b0, apb_pwrite = 1'b0;
  logic [11:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;

  // Outputs
  logic [DELIVER_LANES-1:0] dlv_valid;
  logic [DELIVER_LANES-1:0][63:0] dlv_pc;
  logic [DELIVER_LANES-1:0][31:0] dlv_inst, dlv_raw, dlv_inst2, dlv_raw2;
  logic [DELIVER_LANES-1:0] dlv_rvc, dlv_rvc2, dlv_exc_valid, dlv_exc_second_half;
  logic [DELIVER_LANES-1:0][1:0] dlv_fusion;
  logic [DELIVER_LANES-1:0][6:0] dlv_ftq_ptr;
  logic [DELIVER_LANES-1:0][3:0] dlv_ftq_offset, dlv_exc_cause;
  logic [PC_READ_PORTS-1:0][63:0] pcr_start_pc, pcr_next_pc;
  logic [PC_READ_PORTS-1:0] pcr_taken_valid;
  logic [PC_READ_PORTS-1:0][3:0] pcr_taken_offset;
  logic ptw_req_valid, ptw_req_id;
  logic [35:0] ptw_req_vpn;
  logic [3:0] ptw_req_mode;
  logic [15:0] ptw_req_asid;
  logic [43:0] ptw_req_root_ppn;
  logic axi_arvalid, axi_rready;
  logic [1:0] axi_arid, axi_arburst;
  logic [47:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize, axi_arprot;
  logic [3:0] axi_arcache;
  logic [31:0] apb_prdata;
  logic apb_pready, apb_pslverr;

  lvf_top dut (.*);

  // Control outputs, which must be known from the first reset edge on
  wire [DELIVER_LANES+5-1:0] control = {
    dlv_valid, axi_arvalid, axi_rready, ptw_req_valid, apb_pready, apb_pslverr
  };

  int cycles_after_reset = 2200;
  int errors = 0;
  int arvalid_cycle = -1;

  task automatic check(string phase, int cycle);
    if ($isunknown(control)) begin
      errors++;
      if (errors <= 10)
        $error("reset from X: %s cycle %0d: control outputs unknown: dlv_valid %b arvalid %b rready %b ptw %b pready %b pslverr %b",
               phase, cycle, dlv_valid, axi_arvalid, axi_rready, ptw_req_valid, apb_pready, apb_pslverr);
    end
  endtask

  initial begin
    void'($value$plusargs("cycles=%d", cycles_after_reset));

    // Hold reset from the unknown start state
    rst_n = 1'b0;
    $display("reset from X: reset held for %0d cycles", ResetCycles);
    for (int cycle = 0; cycle < ResetCycles; cycle++) begin
      @(negedge clk);
      check("reset", cycle);
      if (control !== '0 && !$isunknown(control))
        $error("reset from X: reset cycle %0d: a control output is high in reset", cycle);
    end

    // Run with idle peers through initialization and the first fetch request
    rst_n = 1'b1;
    $display("reset from X: reset released, running %0d cycles", cycles_after_reset);
    for (int cycle = 0; cycle < cycles_after_reset; cycle++) begin
      @(negedge clk);
      check("run", cycle);
      if (arvalid_cycle < 0 && axi_arvalid === 1'b1) arvalid_cycle = cycle;
      if (cycle % 500 == 0) $display("reset from X: cycle %0d, %0d unknown so far", cycle, errors);
    end

    if (arvalid_cycle < 0) $error("reset from X: no fetch request in %0d cycles", cycles_after_reset);
    else $display("reset from X: first fetch request %0d cycles after reset", arvalid_cycle);
    if (errors == 0 && arvalid_cycle >= 0) $display("reset from X: PASS, control outputs known");
    else $error("reset from X: FAIL, %0d cycles with unknown control outputs", errors);
    $finish;
  end
endmodule
