// Memory-side unit testbench

module lvf_mem_tb;

  import lvf_pkg::*;
  import lvf_mem_tb_pkg::*;

  localparam int unsigned DRAIN_LIMIT = 20000;
  localparam int unsigned RESPONSE_LIMIT = 4000;
  localparam int unsigned MSHRS_TOTAL = 4;

  // Address spaces
  localparam logic [SATP_PPN_W-1:0] ROOT_A = 44'h100;
  localparam logic [SATP_PPN_W-1:0] ROOT_B = 44'h200;
  localparam logic [SATP_PPN_W-1:0] ROOT_C = 44'h300;
  localparam logic [SATP_PPN_W-1:0] ROOT_A48 = 44'h400;
  localparam asid_t ASID_A = 16'h0011;
  localparam asid_t ASID_B = 16'h0022;
  localparam asid_t ASID_C = 16'h0033;

  // Virtual layout shared by spaces A and C (Sv39) and B (Sv48)
  localparam vaddr_t CODE_VA = 50'h0_0000_0040_0000;
  localparam vaddr_t MEGA_VA = 50'h0_0000_0080_0000;
  localparam vaddr_t GIGA_VA = 50'h0_0010_0000_0000;
  localparam vaddr_t GLOBAL_VA = 50'h0_0000_7000_0000;
  localparam vaddr_t TOP39_VA = 50'h0_003F_FFFF_F000;
  localparam vaddr_t NEG39_VA = 50'h3_FFC0_0000_0000;
  localparam vaddr_t TOP48_VA = 50'h0_7FFF_FFFF_F000;
  localparam vaddr_t NEG48_VA = 50'h3_8000_0000_0000;
  localparam vaddr_t TERA_VA = 50'h0_0100_0000_0000;
  localparam paddr_t CODE_PA = 48'h0000_8000_0000;
  localparam paddr_t CODE_C_PA = 48'h0000_8800_0000;
  localparam paddr_t MEGA_PA = 48'h0000_9000_0000;
  localparam paddr_t GIGA_PA = 48'h0040_0000_0000;
  localparam paddr_t GLOBAL_PA = 48'h0000_A000_0000;
  localparam paddr_t TERA_PA = 48'h0080_0000_0000;
  localparam paddr_t EDGE_PA = 48'h0000_B000_0000;
  localparam int unsigned CODE_PAGES = 12;

  // Clock, reset and DUT

  logic                  clk;
  logic                  rst_n;
  logic                  init_done;
  mem_events_t           events;
  logic                  pf_req_valid;
  logic                  pf_req_ready;
  ftq_ptr_t              pf_req_ptr;
  vaddr_t                pf_req_start_pc;
  cfg_enable_t           cfg;
  be_redirect_t          be_redirect;

  logic                  ptw_req_valid;
  logic                  ptw_req_ready;
  logic [WALK_ID_W-1:0]  ptw_req_id;
  logic [VPN_W-1:0]      ptw_req_vpn;
  logic [3:0]            ptw_req_mode;
  logic [ASID_W-1:0]     ptw_req_asid;
  logic [SATP_PPN_W-1:0] ptw_req_root_ppn;
  logic                  ptw_resp_valid;
  logic [WALK_ID_W-1:0]  ptw_resp_id;
  logic [PPN_W-1:0]      ptw_resp_ppn;
  logic [1:0]            ptw_resp_level;
  logic                  ptw_resp_x;
  logic                  ptw_resp_u;
  logic                  ptw_resp_g;
  logic [1:0]            ptw_resp_fault;

  logic                  axi_arvalid;
  logic                  axi_arready;
  logic [AXI_ID_W-1:0]   axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [7:0]            axi_arlen;
  logic [2:0]            axi_arsize;
  logic [1:0]            axi_arburst;
  logic [3:0]            axi_arcache;
  logic [2:0]            axi_arprot;
  logic                  axi_rvalid;
  logic                  axi_rready;
  logic [AXI_ID_W-1:0]   axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [1:0]            axi_rresp;
  logic                  axi_rlast;

  lvf_fetch_mem_if ifu ();

  lvf_fetch_mem dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .cfg             (cfg),
      .be_redirect     (be_redirect),
      .ifu             (ifu.mem),
      .events          (events),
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

  lvf_mem_l2_model l2 (
      .clk        (clk),
      .rst_n      (rst_n),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_arsize (axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arcache(axi_arcache),
      .axi_arprot (axi_arprot),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready),
      .axi_rid    (axi_rid),
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast)
  );

  lvf_mem_walker_model walker (
      .clk             (clk),
      .rst_n           (rst_n),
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
      .ptw_resp_fault  (ptw_resp_fault)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Scoreboard state

  typedef struct {
    ftq_ptr_t                ptr;
    vaddr_t                  vaddr;
    logic                    crosses;
    line_ref_t               line [2];
    logic [WINDOW_BITS-1:0]  data;
    longint unsigned         accepted;
    logic                    expect_fast;
  } pending_t;

  typedef struct packed {
    logic     valid;
    logic     all;
    ftq_ptr_t ptr;
  } kill_t;

  string            test_name;
  int unsigned      seed;
  fetch_ctx_t       ctx_now;
  pending_t         pending[$];
  ftq_ptr_t         next_ptr;
  logic [1:0]       legal_lines[paddr_t];
  int unsigned      responses;
  int unsigned      exceptions_seen;
  int unsigned      kills_seen;
  int unsigned      fast_checked;
  int unsigned      cover_sfence_response;
  int unsigned      cover_fence_fill;
  int unsigned      cover_sfence_walk;
  int unsigned      cover_resp_held;
  int unsigned      cover_kill_response;
  int unsigned      cover_kill_request;
  int unsigned      cover_first_cycle_request;
  int unsigned      cover_first_cycle_prefetch;
  int unsigned      cover_mode_return;
  int unsigned      cover_wait_cycles;
  longint unsigned  last_response_cycle;
  longint unsigned  response_cycles[$];
  bit               record_responses;
  longint unsigned  rst_release_cycle;
  longint unsigned  last_axi_activity;
  bit               in_reset;
  bit               accepted_now;
  bit               resp_hold_check;
  logic             hold_valid;
  ftq_ptr_t         hold_ptr;
  vaddr_t           hold_vaddr;
  logic [WINDOW_BITS-1:0] hold_data;
  logic [1:0]       hold_exc;
  exc_cause_e [1:0] hold_cause;

  // Prefetch driver state: blocks offered at pf_ptr, and what the prefetcher did
  vaddr_t           pf_q[$];
  ftq_ptr_t         pf_ahead_q[$];
  bit               pf_live;
  bit               pf_req_ready_seen;
  int unsigned      pf_taken;
  int unsigned      pf_events;
  int unsigned      pf_walks;
  int unsigned      demand_walks;
  int unsigned      pf_alloc_busy;
  longint unsigned  last_pf_activity;

  // Driver requests, set by the test between clock edges
  vaddr_t           issue_q[$];
  bit               fast_q[$];
  bit               req_fast;
  int unsigned      ar_total;
  int unsigned      issue_gap_percent;
  int unsigned      resp_ready_percent;
  kill_t            kill_next;
  be_redirect_t     redirect_next;
  bit               req_live;

  function automatic fetch_ctx_t machine_ctx();
    fetch_ctx_t ctx;
    ctx           = '0;
    ctx.priv      = PRIV_M;
    ctx.satp_mode = SATP_BARE;
    return ctx;
  endfunction

  // Reference window for a request accepted now
  function automatic pending_t expect_window(ftq_ptr_t ptr, vaddr_t vaddr);
    pending_t item;
    line_data_t lines [2];
    item.ptr      = ptr;
    item.vaddr    = vaddr;
    item.crosses  = vaddr[5];
    item.line[0]  = line_ref(env.world, ctx_now, vaddr & ~vaddr_t'(LINE_BYTES - 1));
    item.line[1]  = line_ref(env.world, ctx_now, (vaddr & ~vaddr_t'(LINE_BYTES - 1)) + vaddr_t'(LINE_BYTES));

    // Line 1 is not looked up behind a faulting line 0, and reports nothing unless the window crosses.
    // An AXI error on line 0 comes after both lines were looked up, so line 1 may still be read.
    if (item.line[0].exc) begin
      logic   line1_fetch;
      paddr_t line1_paddr;
      line1_fetch        = item.line[0].fetch && item.line[1].fetch;
      line1_paddr        = item.line[1].paddr;
      item.line[1]       = item.line[0];
      item.line[1].fetch = line1_fetch;
      item.line[1].paddr = line1_paddr;
    end
    if (!item.crosses) begin
      item.line[1].exc   = 1'b0;
      item.line[1].fetch = 1'b0;
    end
    item.accepted = env.cycle;
    item.expect_fast = 1'b0;
    for (int k = 0; k < 2; k++) begin
      lines[k] = item.line[k].exc ? '0 : env.world.line_data(item.line[k].paddr);
      if (item.line[k].fetch) begin
        if (!legal_lines.exists(item.line[k].paddr)) legal_lines[item.line[k].paddr] = 2'b00;
        legal_lines[item.line[k].paddr] |= (ctx_now.priv == PRIV_U) ? 2'b01 : 2'b10;
      end
    end
    for (int parcel = 0; parcel < WINDOW_PARCELS; parcel++) begin
      int unsigned byte_index;
      byte_index = int'(vaddr[5:0]) + 2 * parcel;
      item.data[parcel*16+:16] = (byte_index < LINE_BYTES) ? lines[0][byte_index*8+:16]
                                                           : lines[1][(byte_index-LINE_BYTES)*8+:16];
    end
    return item;
  endfunction

  function automatic logic parcel_in_line1(vaddr_t vaddr, int parcel);
    return int'(vaddr[5:0]) + 2 * parcel >= LINE_BYTES;
  endfunction

  // Compare one response with the oldest outstanding request
  function automatic void check_response(pending_t item);
    if (ifu.resp_ptr != item.ptr || ifu.resp_vaddr != item.vaddr) begin
      env.fail($sformatf("response ptr %0d.%0d vaddr %h, expected ptr %0d.%0d vaddr %h", ifu.resp_ptr.wrap,
                         ifu.resp_ptr.idx, ifu.resp_vaddr, item.ptr.wrap, item.ptr.idx, item.vaddr));
      return;
    end
    for (int k = 0; k < 2; k++) begin
      if (ifu.resp_exc_valid[k] != item.line[k].exc
          || (item.line[k].exc && ifu.resp_exc_cause[k] != item.line[k].cause)) begin
        env.fail($sformatf("vaddr %h line %0d: exception %b cause %0d, expected %b cause %0d (priv %0d mode %0d)",
                           item.vaddr, k, ifu.resp_exc_valid[k], ifu.resp_exc_cause[k], item.line[k].exc,
                           item.line[k].cause, ctx_now.priv, ctx_now.satp_mode));
      end
    end
    for (int parcel = 0; parcel < WINDOW_PARCELS; parcel++) begin
      int k;
      k = parcel_in_line1(item.vaddr, parcel) ? 1 : 0;
      if (!item.line[k].exc && ifu.resp_data[parcel*16+:16] !== item.data[parcel*16+:16]) begin
        env.fail($sformatf("vaddr %h parcel %0d: data %h, expected %h (paddr %h)", item.vaddr, parcel,
                           ifu.resp_data[parcel*16+:16], item.data[parcel*16+:16], item.line[k].paddr));
        break;
      end
    end
    if (item.line[0].exc || (item.crosses && item.line[1].exc)) exceptions_seen++;
  endfunction

  function automatic logic killed_by(pending_t item, kill_t kill);
    return kill.all || ftq_younger(item.ptr, kill.ptr);
  endfunction

  // Monitor and scoreboard

  always @(posedge clk) begin
    if (env != null) begin
      env.cycle++;
      accepted_now = 1'b0;

      if (!rst_n) begin
        if (ifu.req_ready) env.fail("req_ready high in reset");
        if (pf_req_ready) env.fail("pf_req_ready high in reset");
        if (ifu.resp_valid) env.fail("resp_valid high in reset");
        if (init_done && in_reset) env.fail("init_done high after a reset edge");
        pending.delete();
        in_reset        = 1'b1;
        resp_hold_check = 1'b0;
        ctx_now         = machine_ctx();
      end else begin
        kill_t kill;
        if (in_reset) rst_release_cycle = env.cycle;
        in_reset = 1'b0;
        kill.valid = ifu.kill_valid;
        kill.all   = ifu.kill_all;
        kill.ptr   = ifu.kill_ptr;

        if (events.parity_error) env.fail("parity_error with no fault injected");
        if (ifu.req_ready && !init_done) env.fail("req_ready high before init_done");
        if (ptw_req_valid && ptw_req_id != 0 && pf_taken == 0) env.fail("prefetch walk requested with no block offered");
        if (pf_req_valid || ptw_req_valid || ptw_resp_valid) last_pf_activity = env.cycle;
        if (ptw_req_valid && ptw_req_ready) begin
          if (ptw_req_id != 0) pf_walks++;
          else demand_walks++;
        end

        // Prefetch handshake: the block's lines become legal to read, the next line too when the
        // window crosses into it
        pf_req_ready_seen = pf_req_valid && pf_req_ready;
        if (pf_req_valid && pf_req_ready) begin
          pf_taken++;
          for (int k = 0; k < 2; k++) begin
            line_ref_t line;
            if (k == 1 && !pf_req_start_pc[5]) continue;
            line = line_ref(env.world, ctx_now,
                            (pf_req_start_pc & ~vaddr_t'(LINE_BYTES - 1)) + vaddr_t'(k * LINE_BYTES));
            if (line.fetch && !line.exc) begin
              if (!legal_lines.exists(line.paddr)) legal_lines[line.paddr] = 2'b00;
              legal_lines[line.paddr] |= (ctx_now.priv == PRIV_U) ? 2'b01 : 2'b10;
            end
          end
        end
        if (pf_req_ready && !cfg.prefetch) env.fail("pf_req_ready high while cfg.prefetch is 0");
        if (pf_req_ready && !init_done) env.fail("pf_req_ready high before init_done");
        if (pf_req_valid && env.cycle == rst_release_cycle) cover_first_cycle_prefetch++;
        // A prefetch never takes one of the last two MSHRs, and each read outstanding holds one
        if (events.prefetch) begin
          pf_events++;
          if (env.reads_busy > MSHRS_TOTAL - 2)
            env.fail($sformatf("prefetch took an MSHR while %0d reads were outstanding", env.reads_busy));
          if (env.reads_busy > pf_alloc_busy) pf_alloc_busy = env.reads_busy;
        end

        // Held response must not change while resp_ready is low, unless a kill removes it
        if (resp_hold_check && !kill.valid && !(ifu.resp_valid && ifu.resp_ptr == hold_ptr && ifu.resp_vaddr == hold_vaddr
                                 && ifu.resp_exc_valid == hold_exc && ifu.resp_exc_cause == hold_cause
                                 && ifu.resp_data === hold_data)) begin
          env.fail($sformatf("response for ptr %0d.%0d dropped or changed while resp_ready was low",
                             hold_ptr.wrap, hold_ptr.idx));
        end

        // A response of a request that this cycle's kill removes must not be valid
        if (kill.valid && ifu.resp_valid && pending.size() > 0 && killed_by(pending[0], kill))
          env.fail($sformatf("resp_valid in the cycle of a kill that removes ptr %0d.%0d", pending[0].ptr.wrap,
                             pending[0].ptr.idx));

        // Response
        if (ifu.resp_valid && ifu.resp_ready) begin
          if (pending.size() == 0) begin
            env.fail($sformatf("response for ptr %0d.%0d vaddr %h with nothing outstanding", ifu.resp_ptr.wrap,
                               ifu.resp_ptr.idx, ifu.resp_vaddr));
          end else begin
            pending_t item;
            item = pending.pop_front();
            check_response(item);
            if (item.expect_fast) begin
              fast_checked++;
              if (env.cycle != item.accepted + 2)
                env.fail($sformatf("hit at vaddr %h answered %0d cycles after acceptance, expected 2",
                                   item.vaddr, env.cycle - item.accepted));
            end
            responses++;
            last_response_cycle = env.cycle;
            if (record_responses) response_cycles.push_back(env.cycle);
          end
        end
        resp_hold_check = ifu.resp_valid && !ifu.resp_ready && !kill.valid;
        hold_ptr   = ifu.resp_ptr;
        hold_vaddr = ifu.resp_vaddr;
        hold_data  = ifu.resp_data;
        hold_exc   = ifu.resp_exc_valid;
        hold_cause = ifu.resp_exc_cause;

        // Hit latency: the answer must come exactly two cycles after acceptance
        foreach (pending[index]) begin
          if (pending[index].expect_fast && env.cycle >= pending[index].accepted + 2) begin
            env.fail($sformatf("hit at vaddr %h not answered two cycles after acceptance", pending[index].vaddr));
            pending[index].expect_fast = 1'b0;
          end
        end

        // Kill
        if (kill.valid) begin
          kills_seen++;
          for (int index = pending.size() - 1; index >= 0; index--) begin
            if (killed_by(pending[index], kill)) pending.delete(index);
          end
        end

        // Context, fence.i and sfence.vma arrive with the redirect
        if (be_redirect.valid) ctx_now = be_redirect.ctx;
        if (be_redirect.valid && be_redirect.sfence.valid && ptw_resp_valid) cover_sfence_response++;
        if (be_redirect.valid && be_redirect.fence_i && env.reads_busy > 0) cover_fence_fill++;
        if (be_redirect.valid && be_redirect.sfence.valid && env.walks_busy > 0) cover_sfence_walk++;
        if (ifu.resp_valid && !ifu.resp_ready) cover_resp_held++;
        if (kill.valid && ifu.resp_valid) cover_kill_response++;
        if (kill.valid && ifu.req_valid && ifu.req_ready) cover_kill_request++;
        if (ifu.req_valid && env.cycle == rst_release_cycle) cover_first_cycle_request++;

        // Request
        if (ifu.req_valid && ifu.req_ready) begin
          pending.push_back(expect_window(ifu.req_ptr, ifu.req_vaddr));
          pending[pending.size()-1].expect_fast = req_fast;
          if (pending.size() > 4) env.fail($sformatf("%0d requests accepted and not answered", pending.size()));
          accepted_now = 1'b1;
        end

        // Responses must keep coming
        if (pending.size() > 0 && env.cycle - last_response_cycle > RESPONSE_LIMIT
            && env.cycle - pending[0].accepted > RESPONSE_LIMIT) begin
          env.fail($sformatf("no response for ptr %0d.%0d vaddr %h in %0d cycles", pending[0].ptr.wrap,
                             pending[0].ptr.idx, pending[0].vaddr, RESPONSE_LIMIT));
          last_response_cycle = env.cycle;
        end

        // Every line read from L2 must belong to a request that may read it
        while (env.ar_log.size() > 0) begin
          ar_record_t record;
          record = env.ar_log.pop_front();
          last_axi_activity = env.cycle;
          ar_total++;
          if (!legal_lines.exists(record.addr))
            env.fail($sformatf("AXI read of line %h that no request may fetch", record.addr));
          else if (!legal_lines[record.addr][record.prot[0]])
            env.fail($sformatf("AXI read of line %h with ARPROT %b, but no fetch of that privilege asked for it",
                               record.addr, record.prot));
        end
        if (axi_rvalid) last_axi_activity = env.cycle;

        // Report progress
        if (env.cycle % 5000 == 0)
          $display("%s: cycle %0d, %0d responses, %0d outstanding, %0d errors", test_name, env.cycle, responses,
                   pending.size(), env.errors);
      end
    end
  end

  // IFU-side driver, changing inputs on the falling edge

  always @(negedge clk) begin
    if (env != null) begin
      if (!rst_n) begin
        pf_req_valid    <= 1'b0;
        pf_live         = 1'b0;
        ifu.req_valid   <= 1'b0;
        ifu.kill_valid  <= 1'b0;
        ifu.kill_all    <= 1'b0;
        ifu.resp_ready  <= 1'b0;
        be_redirect     <= '0;
        req_live        = 1'b0;
        next_ptr        = '0;
      end else begin
        if (accepted_now) begin
          req_live = 1'b0;
          next_ptr = ftq_ptr_inc(next_ptr);
        end

        // Kill and redirect for this cycle
        ifu.kill_valid <= kill_next.valid;
        ifu.kill_all   <= kill_next.all;
        ifu.kill_ptr   <= kill_next.ptr;
        be_redirect    <= redirect_next;
        if (kill_next.valid) begin
          // The held request is replaced by the fetch of the kill target
          next_ptr = ftq_ptr_inc(kill_next.ptr);
          req_live = 1'b0;
        end
        kill_next     = '0;
        redirect_next = '0;

        // Window request
        if (!req_live && issue_q.size() > 0 && !env.rng.chance(issue_gap_percent)) begin
          ifu.req_vaddr <= issue_q.pop_front();
          ifu.req_ptr   <= next_ptr;
          req_fast = (fast_q.size() > 0) ? fast_q.pop_front() : 1'b0;
          req_live = 1'b1;
        end
        ifu.req_valid  <= req_live;
        ifu.resp_ready <= env.rng.chance(resp_ready_percent);

        // Prefetch requests, held until taken like the FTQ's pf_ptr
        if (pf_live && pf_req_ready_seen) begin
          pf_live = 1'b0;
        end
        if (!pf_live && pf_q.size() > 0) begin
          pf_req_start_pc <= pf_q.pop_front();
          pf_req_ptr      <= pf_ahead_q.pop_front();
          pf_live = 1'b1;
        end
        pf_req_valid <= pf_live;
      end
    end
  end

  // Test helpers

  // Tests act just after the rising edge, the driver on the falling edge
  task automatic step(int unsigned cycles = 1);
    repeat (cycles) begin
      @(posedge clk);
      #2;
    end
  endtask

  task automatic do_reset(int unsigned cycles);
    rst_n = 1'b0;
    issue_q.delete();
    fast_q.delete();
    pf_q.delete();
    pf_ahead_q.delete();
    kill_next     = '0;
    redirect_next = '0;
    step(cycles);
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    int unsigned waited;
    waited = 0;
    while (!init_done) begin
      step();
      waited++;
      if (waited > 2100) begin
        env.fail("init_done did not rise within 2,048 cycles of reset");
        break;
      end
    end
  endtask

  // Wait until every request is answered and the L2 and walker are quiet
  task automatic drain();
    int unsigned waited;
    waited = 0;
    while (issue_q.size() > 0 || req_live || pending.size() > 0 || env.cycle - last_axi_activity < 60) begin
      step();
      waited++;
      if (waited > DRAIN_LIMIT) begin
        env.fail($sformatf("drain: %0d requests still outstanding after %0d cycles", pending.size(), waited));
        break;
      end
    end
  endtask

  // Issue a kill in the next cycle, with a back-end redirect when given
  task automatic kill_at(logic all, ftq_ptr_t ptr);
    kill_next.valid = 1'b1;
    kill_next.all   = all;
    kill_next.ptr   = ptr;
  endtask

  function automatic ftq_ptr_t ptr_before(ftq_ptr_t ptr);
    ftq_ptr_t result;
    result = ptr;
    if (ptr.idx == 0) begin
      result.idx  = FTQ_IDX_W'(FTQ_ENTRIES - 1);
      result.wrap = ~ptr.wrap;
    end else begin
      result.idx = ptr.idx - 1'b1;
    end
    return result;
  endfunction

  // Send a flush redirect with a new context, killing every request in flight
  task automatic redirect(fetch_ctx_t ctx, logic fence_i = 1'b0, sfence_t sfence = '0);
    be_redirect_t rd;
    rd                = '0;
    rd.valid          = 1'b1;
    rd.kind           = REDIRECT_FLUSH;
    rd.ptr            = ptr_before(next_ptr);
    rd.ctx            = ctx;
    rd.fence_i        = fence_i;
    rd.sfence         = sfence;
    redirect_next     = rd;
    kill_at(env.rng.chance(50), ptr_before(pending.size() > 0 ? pending[0].ptr : next_ptr));
    step();
  endtask

  // Contexts

  function automatic fetch_ctx_t pmp_open(fetch_ctx_t ctx);
    ctx.pmpcfg[15]  = 8'h1C;
    ctx.pmpaddr[15] = '1;
    return ctx;
  endfunction

  function automatic fetch_ctx_t space_ctx(priv_e priv, int space);
    fetch_ctx_t ctx;
    ctx      = '0;
    ctx.priv = priv;
    unique case (space)
      0: begin
        ctx.satp_mode = SATP_SV39;
        ctx.satp_asid = ASID_A;
        ctx.satp_ppn  = ROOT_A;
      end
      1: begin
        ctx.satp_mode = SATP_SV48;
        ctx.satp_asid = ASID_B;
        ctx.satp_ppn  = ROOT_B;
      end
      2: begin
        ctx.satp_mode = SATP_SV39;
        ctx.satp_asid = ASID_C;
        ctx.satp_ppn  = ROOT_C;
      end
      default: ctx.satp_mode = SATP_BARE;
    endcase
    return pmp_open(ctx);
  endfunction

  // Page tables of the three spaces
  function automatic void build_tables();
    mem_world world;
    world = env.world;
    world.add_space(ROOT_A, ASID_A, SATP_SV39);
    world.add_space(ROOT_B, ASID_B, SATP_SV48);
    world.add_space(ROOT_C, ASID_C, SATP_SV39);
    for (int page = 0; page < CODE_PAGES; page++) begin
      logic [VPN_W-1:0] vpn;
      logic u;
      logic x;
      logic [1:0] fault;
      vpn   = VPN_W'((CODE_VA >> 12) + page);
      u     = (page < 6);
      x     = (page != 8);
      fault = (page == 9) ? 2'd1 : (page == 10) ? 2'd2 : 2'd0;
      if (page != 11) begin
        world.add_leaf(ROOT_A, 1'b0, 0, vpn, PPN_W'((CODE_PA >> 12) + ((page * 5) % CODE_PAGES)), x, u, fault);
        world.add_leaf(ROOT_B, 1'b0, 0, vpn, PPN_W'((CODE_PA >> 12) + ((page * 7) % CODE_PAGES)), x, u, fault);
        world.add_leaf(ROOT_C, 1'b0, 0, vpn, PPN_W'((CODE_C_PA >> 12) + page), x, u, fault);
      end
    end
    world.add_leaf(ROOT_A, 1'b0, 1, VPN_W'(MEGA_VA >> 12), PPN_W'(MEGA_PA >> 12), 1'b1, 1'b1, 2'd0);
    world.add_leaf(ROOT_B, 1'b0, 1, VPN_W'(MEGA_VA >> 12), PPN_W'(MEGA_PA >> 12), 1'b1, 1'b0, 2'd0);
    world.add_leaf(ROOT_A, 1'b0, 2, VPN_W'(GIGA_VA >> 12), PPN_W'(GIGA_PA >> 12), 1'b1, 1'b0, 2'd0);
    world.add_leaf(ROOT_B, 1'b0, 2, VPN_W'(GIGA_VA >> 12), PPN_W'(GIGA_PA >> 12), 1'b1, 1'b1, 2'd0);
    world.add_leaf(ROOT_B, 1'b0, 3, VPN_W'(TERA_VA >> 12), PPN_W'(TERA_PA >> 12), 1'b1, 1'b1, 2'd0);
    world.add_leaf(ROOT_A, 1'b0, 0, VPN_W'(TOP39_VA >> 12), PPN_W'(EDGE_PA >> 12), 1'b1, 1'b1, 2'd0);
    world.add_leaf(ROOT_A, 1'b0, 0, VPN_W'(NEG39_VA >> 12), PPN_W'((EDGE_PA >> 12) + 1), 1'b1, 1'b1, 2'd0);
    world.add_leaf(ROOT_B, 1'b0, 0, VPN_W'(TOP48_VA >> 12), PPN_W'((EDGE_PA >> 12) + 2), 1'b1, 1'b1, 2'd0);
    world.add_leaf(ROOT_B, 1'b0, 0, VPN_W'(NEG48_VA >> 12), PPN_W'((EDGE_PA >> 12) + 3), 1'b1, 1'b1, 2'd0);
    world.add_leaf('0, 1'b1, 0, VPN_W'(GLOBAL_VA >> 12), PPN_W'(GLOBAL_PA >> 12), 1'b1, 1'b0, 2'd0);
    world.add_leaf('0, 1'b1, 0, VPN_W'((GLOBAL_VA >> 12) + 1), PPN_W'((GLOBAL_PA >> 12) + 1), 1'b1, 1'b0, 2'd0);
  endfunction

  // Address pools
  function automatic vaddr_t random_offset(vaddr_t base, int unsigned span);
    return base + vaddr_t'(env.rng.below(span / 2) * 2);
  endfunction

  function automatic vaddr_t random_address(fetch_ctx_t ctx);
    int unsigned pick;
    pick = env.rng.below(100);
    if (ctx.priv == PRIV_M || ctx.satp_mode == SATP_BARE) begin
      if (pick < 70) return random_offset(vaddr_t'(CODE_PA), 8 * 4096);
      if (pick < 85) return random_offset(vaddr_t'(GLOBAL_PA), 4096);
      if (pick < 95) return random_offset(vaddr_t'(CODE_PA) + vaddr_t'(16'h3FC0), 128);
      return random_offset(50'h0_FFFF_FFFF_FF00, 256);
    end
    if (pick < 60) return random_offset(CODE_VA, CODE_PAGES * 4096);
    if (pick < 65) return random_offset(CODE_VA + vaddr_t'(12'hFC0), 128);
    if (pick < 72) return random_offset(MEGA_VA, 1 << 21);
    if (pick < 78) return random_offset(GIGA_VA + vaddr_t'(env.rng.below(1 << 18) << 12), 4096);
    if (pick < 86) return random_offset(GLOBAL_VA, 2 * 4096);
    if (pick < 90) return random_offset(TERA_VA + vaddr_t'(env.rng.below(1 << 20) << 12), 4096);
    if (pick < 93) return random_offset(TOP39_VA + vaddr_t'(12'hF00), 256);
    if (pick < 96) return random_offset(TOP48_VA + vaddr_t'(12'hF00), 256);
    if (pick < 98) return random_offset(NEG39_VA, 256);
    return random_offset(NEG48_VA, 256);
  endfunction

  // Tests

  `include "lvf_mem_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "mem_smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = lvf_tb_common_pkg::run_seed;
    env = new(seed);
    build_tables();
    cfg                = '1;
    be_redirect        = '0;
    rst_n              = 1'b0;
    next_ptr           = '0;
    ctx_now            = machine_ctx();
    issue_gap_percent  = 20;
    resp_ready_percent = 100;
    kill_next          = '0;
    redirect_next      = '0;
    req_live           = 1'b0;
    in_reset           = 1'b0;
    resp_hold_check    = 1'b0;
    ifu.req_valid      = 1'b0;
    ifu.req_ptr        = '0;
    ifu.req_vaddr      = '0;
    ifu.resp_ready     = 1'b0;
    ifu.kill_valid     = 1'b0;
    ifu.kill_all       = 1'b0;
    ifu.kill_ptr       = '0;
    ifu.req_lookup     = 1'b0;
    ifu.uop_valid      = 1'b0;
    ifu.uop_ptr        = '0;
    ifu.uop_hit        = 1'b0;
    ifu.uop_miss_valid = 1'b0;
    ifu.uop_miss_ptr   = '0;
    pf_req_valid       = 1'b0;
    pf_req_ptr         = '0;
    pf_req_start_pc    = '0;
    pf_live            = 1'b0;
    pf_req_ready_seen  = 1'b0;
    $display("%s: seed %0d", test_name, seed);
    step(8);
    rst_n = 1'b1;
    run_test(test_name);
    drain();
    check_scenarios(test_name);
    $display("%s: %0d responses, %0d with exceptions, %0d hit latencies checked, %0d kills, %0d walks, %0d errors",
             test_name, responses, exceptions_seen, fast_checked, kills_seen, env.walk_count, env.errors);
    if (env.errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d: %0d errors", test_name, seed, env.errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 400000;
    wait (env != null);
    wait (env.cycle >= limit);
    env.errors++;
    $error("watchdog: %0d cycles", limit);
    $display("FAIL %s seed %0d: watchdog", test_name, seed);
    $fatal(1, "watchdog");
  end

endmodule
