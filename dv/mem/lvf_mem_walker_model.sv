// Page walker model

module lvf_mem_walker_model
  import lvf_pkg::*;
  import lvf_mem_tb_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  ptw_req_valid,
    output logic                  ptw_req_ready,
    input  logic [WALK_ID_W-1:0]  ptw_req_id,
    input  logic [VPN_W-1:0]      ptw_req_vpn,
    input  logic [3:0]            ptw_req_mode,
    input  logic [ASID_W-1:0]     ptw_req_asid,
    input  logic [SATP_PPN_W-1:0] ptw_req_root_ppn,
    output logic                  ptw_resp_valid,
    output logic [WALK_ID_W-1:0]  ptw_resp_id,
    output logic [PPN_W-1:0]      ptw_resp_ppn,
    output logic [1:0]            ptw_resp_level,
    output logic                  ptw_resp_x,
    output logic                  ptw_resp_u,
    output logic                  ptw_resp_g,
    output logic [1:0]            ptw_resp_fault
);

  localparam int unsigned IDS = 1 << WALK_ID_W;

  typedef struct {
    logic            busy;
    logic            stale;
    walk_resp_t      resp;
    longint unsigned due;
  } walk_t;

  walk_t walks[IDS];

  logic                  req_pending;
  logic [WALK_ID_W-1:0]  req_id;
  logic [VPN_W-1:0]      req_vpn;
  logic [3:0]            req_mode;
  logic [ASID_W-1:0]     req_asid;
  logic [SATP_PPN_W-1:0] req_root;

  initial begin
    for (int id = 0; id < IDS; id++) walks[id].busy = 1'b0;
    ptw_req_ready  = 1'b0;
    ptw_resp_valid = 1'b0;
    ptw_resp_id    = '0;
    ptw_resp_ppn   = '0;
    ptw_resp_level = '0;
    ptw_resp_x     = 1'b0;
    ptw_resp_u     = 1'b0;
    ptw_resp_g     = 1'b0;
    ptw_resp_fault = '0;
    req_pending    = 1'b0;
  end

  task automatic drive_resp(input logic [WALK_ID_W-1:0] id, input walk_resp_t resp);
    ptw_resp_valid <= 1'b1;
    ptw_resp_id    <= id;
    ptw_resp_ppn   <= resp.ppn;
    ptw_resp_level <= resp.level;
    ptw_resp_x     <= resp.x;
    ptw_resp_u     <= resp.u;
    ptw_resp_g     <= resp.g;
    ptw_resp_fault <= resp.fault;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        if (env != null && env.stale_after_reset && walks[id].busy) begin
          walks[id].stale = 1'b1;
          walks[id].due   = env.cycle + 2 + env.rng.below(6);
        end else begin
          walks[id].busy = 1'b0;
        end
      end
      if (ptw_req_valid) env.fail("walker: request valid in reset");
      ptw_req_ready  <= 1'b0;
      ptw_resp_valid <= 1'b0;
      req_pending    <= 1'b0;
    end else begin
      // Check the request handshake
      if (req_pending && !(ptw_req_valid && ptw_req_id == req_id && ptw_req_vpn == req_vpn
                           && ptw_req_mode == req_mode && ptw_req_asid == req_asid
                           && ptw_req_root_ppn == req_root)) begin
        env.fail($sformatf("walker: request withdrawn or changed before ready (id %0d vpn %h)", req_id, req_vpn));
      end

      if (ptw_req_valid && ptw_req_ready) begin
        satp_mode_e mode;
        mode = satp_mode_e'(ptw_req_mode);
        if (walks[ptw_req_id].busy && !walks[ptw_req_id].stale)
          env.fail($sformatf("walker: second walk on ID %0d while one is outstanding", ptw_req_id));
        if (mode != SATP_SV39 && mode != SATP_SV48)
          env.fail($sformatf("walker: request mode %0d", ptw_req_mode));
        if (mode == SATP_SV39 && ptw_req_vpn[35:26] != '0 && ptw_req_vpn[35:26] != '1)
          env.fail($sformatf("walker: Sv39 VPN %h not sign-extended from address bit 38", ptw_req_vpn));
        if (!env.world.space_mode.exists(ptw_req_root_ppn))
          env.fail($sformatf("walker: root %h is not a page table", ptw_req_root_ppn));
        else if (env.world.space_mode[ptw_req_root_ppn] != mode
                 || env.world.space_asid[ptw_req_root_ppn] != ptw_req_asid)
          env.fail($sformatf("walker: root %h walked with mode %0d ASID %h, the space is mode %0d ASID %h",
                             ptw_req_root_ppn, ptw_req_mode, ptw_req_asid,
                             env.world.space_mode[ptw_req_root_ppn], env.world.space_asid[ptw_req_root_ppn]));
        walks[ptw_req_id].busy  = 1'b1;
        walks[ptw_req_id].stale = 1'b0;
        walks[ptw_req_id].resp  = env.world.walk(ptw_req_root_ppn, mode, ptw_req_vpn);
        walks[ptw_req_id].due   = env.cycle + env.rng.range(env.walk_latency_min, env.walk_latency_max);
        env.walk_count++;
      end
      req_pending <= ptw_req_valid && !ptw_req_ready;
      req_id      <= ptw_req_id;
      req_vpn     <= ptw_req_vpn;
      req_mode    <= ptw_req_mode;
      req_asid    <= ptw_req_asid;
      req_root    <= ptw_req_root_ppn;
      ptw_req_ready <= env.rng.chance(env.ptw_ready_percent);

      env.walks_busy = 0;
      for (int id = 0; id < IDS; id++) if (walks[id].busy) env.walks_busy++;

      // Answer one due walk, or now and then a response nobody asked for
      begin
        int candidates[$];
        candidates.delete();
        for (int id = 0; id < IDS; id++) begin
          if (walks[id].busy && walks[id].due <= env.cycle + 1) candidates.push_back(id);
        end
        if (!env.walk_hold && candidates.size() > 0) begin
          int id;
          id = candidates[env.rng.below(candidates.size())];
          drive_resp(WALK_ID_W'(id), walks[id].resp);
          walks[id].busy = 1'b0;
        end else if (env.spurious_percent != 0 && env.rng.chance(env.spurious_percent)) begin
          int id;
          walk_resp_t bogus;
          id = env.rng.below(IDS);
          if (!walks[id].busy) begin
            bogus.ppn   = PPN_W'(env.rng.next());
            bogus.level = 2'(env.rng.below(4));
            bogus.x     = 1'b1;
            bogus.u     = env.rng.chance(50);
            bogus.g     = env.rng.chance(50);
            bogus.fault = 2'd0;
            drive_resp(WALK_ID_W'(id), bogus);
            env.spurious_responses++;
          end else begin
            ptw_resp_valid <= 1'b0;
          end
        end else begin
          ptw_resp_valid <= 1'b0;
        end
      end
    end
  end

endmodule
