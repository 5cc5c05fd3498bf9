// Page walker model

module lvf_tb_walker
  import lvf_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        ptw_req_valid,
    output logic        ptw_req_ready,
    input  logic        ptw_req_id,
    input  logic [35:0] ptw_req_vpn,
    input  logic [ 3:0] ptw_req_mode,
    input  logic [15:0] ptw_req_asid,
    input  logic [43:0] ptw_req_root_ppn,
    output logic        ptw_resp_valid,
    output logic        ptw_resp_id,
    output logic [35:0] ptw_resp_ppn,
    output logic [ 1:0] ptw_resp_level,
    output logic        ptw_resp_x,
    output logic        ptw_resp_u,
    output logic        ptw_resp_g,
    output logic [ 1:0] ptw_resp_fault
);

  typedef struct {
    bit          busy;
    bit          stale;
    logic [35:0] vpn;
    logic [3:0]  mode;
    logic [15:0] asid;
    logic [43:0] root;
    longint      ready_at;
    longint      ppn;
    int          level;
    int          fault;
    bit          x, u, g;
  } walk_t;

  // Knobs
  int unsigned latency_min = 2;
  int unsigned latency_max = 40;
  int unsigned ready_percent = 70;
  int unsigned fault_permille = 0;
  int unsigned spurious_permille = 0;
  int unsigned prefetch_fault_permille = 0;
  bit          stale_after_reset = 0;
  int          verbosity = 0;

  walk_t       walks[2];
  longint      now = 0;
  int          requests = 0;
  int          faults_injected = 0;
  int          prefetch_faults_injected = 0;

  initial begin
    void'($value$plusargs("ptw_latency_min=%d", latency_min));
    void'($value$plusargs("ptw_latency_max=%d", latency_max));
    void'($value$plusargs("ptw_ready_pct=%d", ready_percent));
    void'($value$plusargs("ptw_fault_permille=%d", fault_permille));
    void'($value$plusargs("ptw_spurious_permille=%d", spurious_permille));
    void'($value$plusargs("ptw_prefetch_fault_permille=%d", prefetch_fault_permille));
    void'($value$plusargs("ptw_stale_after_reset=%d", stale_after_reset));
    void'($value$plusargs("verbose=%d", verbosity));
    foreach (walks[i]) walks[i].busy = 0;
    ptw_req_ready = 0;
    ptw_resp_valid = 0;
    ptw_resp_id = 0;
    ptw_resp_ppn = 0;
    ptw_resp_level = 0;
    ptw_resp_x = 0;
    ptw_resp_u = 0;
    ptw_resp_g = 0;
    ptw_resp_fault = 0;
  end

  // Walk from the request's own root, never from the current satp. The
  // tables are read when the request is taken, so a response can carry a
  // translation that a later store has changed.
  task automatic walk(int id);
    lvf_walk(int'(walks[id].mode), longint'(walks[id].root), longint'(walks[id].vpn), walks[id].ppn,
             walks[id].level, walks[id].x, walks[id].u, walks[id].g, walks[id].fault);
  endtask

  task automatic respond(int id);
    longint ppn = walks[id].ppn;
    int level = walks[id].level;
    int fault = walks[id].fault;
    bit x = walks[id].x, u = walks[id].u, g = walks[id].g;
    if (fault == 0 && fault_permille != 0 && ($urandom % 1000) < fault_permille) begin
      fault = chance(50) ? 1 : 2;
      faults_injected++;
      lvf_note_walk_fault(longint'(walks[id].vpn));
    end

    // A prefetch walk's fault reaches no op, so the model is not told
    if (id == 1 && fault == 0 && prefetch_fault_permille != 0 && ($urandom % 1000) < prefetch_fault_permille) begin
      fault = chance(50) ? 1 : 2;
      prefetch_faults_injected++;
    end
    ptw_resp_valid <= 1;
    ptw_resp_id <= 1'(id);
    ptw_resp_ppn <= 36'(ppn);
    ptw_resp_level <= 2'(level);
    ptw_resp_x <= x;
    ptw_resp_u <= u;
    ptw_resp_g <= g;
    ptw_resp_fault <= 2'(fault);
  endtask

  always @(posedge clk) begin
    now++;
    ptw_resp_valid <= 0;
    if (!rst_n) begin
      foreach (walks[i]) begin
        if (walks[i].busy && stale_after_reset) walks[i].stale = 1;
        else walks[i].busy = 0;
        walks[i].ready_at = now + 2;
      end
      ptw_req_ready <= 0;
    end else begin
      // Check and take a request
      if (ptw_req_valid && ptw_req_ready) begin
        if (walks[ptw_req_id].busy && !walks[ptw_req_id].stale)
          tb_error($sformatf("walker: second walk on ID %0d while one is outstanding", ptw_req_id));
        if (ptw_req_mode != 4'd8 && ptw_req_mode != 4'd9)
          tb_error($sformatf("walker: request mode %0d, expected 8 or 9", ptw_req_mode));
        walks[ptw_req_id].busy = 1;
        walks[ptw_req_id].stale = 0;
        walks[ptw_req_id].vpn = ptw_req_vpn;
        walks[ptw_req_id].mode = ptw_req_mode;
        walks[ptw_req_id].asid = ptw_req_asid;
        walks[ptw_req_id].root = ptw_req_root_ppn;
        walks[ptw_req_id].ready_at = now + pick(latency_min, latency_max);
        walk(int'(ptw_req_id));
        requests++;
        if (verbosity > 0)
          $display("walker: %0d request %0d vpn %h mode %0d asid %0d root %h: ppn %h level %0d fault %0d", now,
                   ptw_req_id, ptw_req_vpn, ptw_req_mode, ptw_req_asid, ptw_req_root_ppn, walks[ptw_req_id].ppn,
                   walks[ptw_req_id].level, walks[ptw_req_id].fault);
      end

      // Answer one walk a cycle, or now and then an ID with none outstanding
      begin
        automatic int candidates[$];
        for (int id = 0; id < 2; id++) if (walks[id].busy && walks[id].ready_at <= now) candidates.push_back(id);
        if (candidates.size() != 0) begin
          automatic int id = candidates[$urandom % candidates.size()];
          respond(id);
          walks[id].busy = 0;
        end else if (spurious_permille != 0 && ($urandom % 1000) < spurious_permille) begin
          for (int id = 0; id < 2; id++)
            if (!walks[id].busy && !(ptw_req_valid && ptw_req_id == 1'(id))) begin
              ptw_resp_valid <= 1;
              ptw_resp_id <= 1'(id);
              ptw_resp_ppn <= 36'($urandom);
              ptw_resp_level <= 2'($urandom);
              ptw_resp_x <= 1;
              ptw_resp_u <= 1'($urandom);
              ptw_resp_g <= 1'($urandom);
              ptw_resp_fault <= 0;
              break;
            end
        end
      end
      ptw_req_ready <= chance(ready_percent);
    end
  end

endmodule
