// Instruction TLB

module lvf_itlb
  import lvf_pkg::*;
  import lvf_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Current context
    input priv_e                       priv,
    input satp_mode_e                  satp_mode,
    input asid_t                       satp_asid,
    input logic       [SATP_PPN_W-1:0] satp_ppn,

    // sfence.vma at the redirect edge
    input logic  sfence_valid,
    input logic  sfence_addr_valid,
    input logic  sfence_asid_valid,
    input vpn_t  sfence_vpn,
    input asid_t sfence_asid,

    // Demand lookups, one per page of a window
    input  logic         [LINES-1:0] lookup_valid,
    input  vaddr_t       [LINES-1:0] lookup_vaddr,
    output itlb_result_t [LINES-1:0] lookup_result,

    // Demand walk
    input  logic        demand_walk_valid,
    input  vpn_t        demand_walk_vpn,
    output logic        demand_walk_ready,
    output logic        demand_walk_done,
    output line_fault_t demand_walk_fault,

    // Prefetch lookup and walk
    input  logic         pf_lookup_valid,
    input  vaddr_t       pf_lookup_vaddr,
    output itlb_result_t pf_lookup_result,
    input  logic         pf_walk_valid,
    input  vpn_t         pf_walk_vpn,
    output logic         pf_walk_ready,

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
    input  logic [ 1:0] ptw_resp_fault
);

  localparam int unsigned DEMAND = 0;
  localparam int unsigned PREFETCH = 1;

  typedef logic [ITLB_ENTRIES-1:0] entry_mask_t;
  typedef logic [ITLB_IDX_W-1:0] entry_idx_t;

  // A walk slot: what was asked, for which address space
  typedef struct packed {
    vpn_t                  vpn;
    asid_t                 asid;
    logic                  sv48;
    logic [SATP_PPN_W-1:0] root;
  } walk_slot_t;

  entry_mask_t                    valid_q;
  itlb_entry_t [ITLB_ENTRIES-1:0] entry_q;
  logic        [ ITLB_PLRU_W-1:0] plru_q;
  logic        [ ITLB_PLRU_W-1:0] plru_next;
  entry_idx_t                     plru_victim;

  walk_state_e [  WALK_SLOTS-1:0] walk_state_q;
  walk_slot_t  [  WALK_SLOTS-1:0] walk_q;
  logic        [  WALK_SLOTS-1:0] walk_stale_q;
  logic                           req_valid_q;
  logic                           req_id_q;

  logic                           translate;
  logic                           sv48;

  assign translate = (priv != PRIV_M) && ((satp_mode == SATP_SV39) || (satp_mode == SATP_SV48));
  assign sv48 = (satp_mode == SATP_SV48);

  // Return 1 when a page of the given level holds the virtual page number
  function automatic logic page_hit(vpn_t page, page_level_e level, vpn_t vpn);
    logic [3:0] part_equal;
    for (int k = 0; k < 4; k++) begin
      part_equal[k] = page[k*LEVEL_BITS+:LEVEL_BITS] == vpn[k*LEVEL_BITS+:LEVEL_BITS];
    end
    return part_equal[3] && (part_equal[2] || (level == LEVEL_512G)) &&
        (part_equal[1] || (level >= LEVEL_1G)) && (part_equal[0] || (level != LEVEL_4K));
  endfunction

  // Return the physical page, taking superpage offsets from the virtual page
  function automatic ppn_t leaf_ppn(ppn_t ppn, page_level_e level, logic [3*LEVEL_BITS-1:0] offset);
    ppn_t leaf;
    leaf = ppn;
    if (level != LEVEL_4K) leaf[0+:LEVEL_BITS] = offset[0+:LEVEL_BITS];
    if (level >= LEVEL_1G) leaf[LEVEL_BITS+:LEVEL_BITS] = offset[LEVEL_BITS+:LEVEL_BITS];
    if (level == LEVEL_512G) leaf[2*LEVEL_BITS+:LEVEL_BITS] = offset[2*LEVEL_BITS+:LEVEL_BITS];
    return leaf;
  endfunction

  // Return 1 when the upper address bits are canonical for the mode
  function automatic logic canonical(logic [VADDR_W-1:38] upper, logic is_sv48);
    if (is_sv48) return (upper[VADDR_W-1:47] == '0) || (upper[VADDR_W-1:47] == '1);
    return (upper == '0) || (upper == '1);
  endfunction

  // Entries usable in the current address space
  entry_mask_t space_match;

  always_comb begin
    for (int i = 0; i < ITLB_ENTRIES; i++) begin
      space_match[i] = valid_q[i] && (entry_q[i].sv48 == sv48) &&
          (entry_q[i].global_page || (entry_q[i].asid == satp_asid));
    end
  end

  // Lookups: two demand ports and the prefetch port
  logic         [ITLB_PORTS-1:0] port_valid;
  vaddr_t       [ITLB_PORTS-1:0] port_vaddr;
  itlb_result_t [ITLB_PORTS-1:0] port_result;
  entry_mask_t  [ITLB_PORTS-1:0] port_hit;

  assign port_valid = {pf_lookup_valid, lookup_valid};
  assign port_vaddr = {pf_lookup_vaddr, lookup_vaddr};
  assign lookup_result = port_result[LINES-1:0];
  assign pf_lookup_result = port_result[ITLB_PREFETCH_PORT];

  for (genvar p = 0; p < ITLB_PORTS; p++) begin : g_lookup
    vpn_t        vpn;
    itlb_entry_t hit_entry;

    assign vpn = port_vaddr[p][12+:VPN_W];

    always_comb begin
      for (int i = 0; i < ITLB_ENTRIES; i++) begin
        port_hit[p][i] = space_match[i] && page_hit(entry_q[i].vpn, entry_q[i].level, vpn);
      end
    end

    // Select the hit entry as an AND-OR of the one-hot match
    always_comb begin
      hit_entry = '0;
      for (int i = 0; i < ITLB_ENTRIES; i++) begin
        hit_entry = hit_entry | (entry_q[i] & {$bits(itlb_entry_t) {port_hit[p][i]}});
      end
    end

    always_comb begin
      port_result[p] = '0;
      port_result[p].exc_cause = EXC_INST_PAGE;
      if (!port_valid[p]) begin
        port_result[p].exc_valid = 1'b0;
      end else if (!translate) begin
        port_result[p].ppn = port_vaddr[p][12+:PPN_W];
        port_result[p].exc_valid = port_vaddr[p][VADDR_W-1:PADDR_W] != '0;
        port_result[p].exc_cause = EXC_INST_ACCESS;
      end else if (!canonical(port_vaddr[p][VADDR_W-1:38], sv48)) begin
        port_result[p].exc_valid = 1'b1;
      end else if (port_hit[p] == '0) begin
        port_result[p].miss = 1'b1;
      end else begin
        port_result[p].ppn = leaf_ppn(hit_entry.ppn, hit_entry.level, vpn[0+:3*LEVEL_BITS]);
        port_result[p].exc_valid = !hit_entry.exec || ((priv == PRIV_U) != hit_entry.user);
        port_result[p].global_page = hit_entry.global_page;
      end
    end
  end

  // Walk starts
  logic [WALK_SLOTS-1:0] walk_start;
  vpn_t [WALK_SLOTS-1:0] walk_start_vpn;

  assign demand_walk_ready = (walk_state_q[DEMAND] == WALK_IDLE);
  assign pf_walk_ready = (walk_state_q[PREFETCH] == WALK_IDLE);
  assign walk_start[DEMAND] = demand_walk_valid && demand_walk_ready;
  assign walk_start[PREFETCH] = pf_walk_valid && pf_walk_ready;
  assign walk_start_vpn[DEMAND] = demand_walk_vpn;
  assign walk_start_vpn[PREFETCH] = pf_walk_vpn;

  // Walker request register, held until accepted
  logic req_accept;
  logic req_load;
  logic req_load_id;

  assign req_accept = req_valid_q && ptw_req_ready;

  always_comb begin
    req_load = 1'b0;
    req_load_id = 1'b0;
    if (!req_valid_q || req_accept) begin
      for (int s = WALK_SLOTS - 1; s >= 0; s--) begin
        if ((walk_state_q[s] == WALK_REQ) && !(req_accept && (int'(req_id_q) == s))) begin
          req_load = 1'b1;
          req_load_id = s[0];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_id_q <= 1'b0;
    end else if (!req_valid_q || req_accept) begin
      req_valid_q <= req_load;
      req_id_q <= req_load_id;
    end
  end

  assign ptw_req_valid = req_valid_q && rst_n;
  assign ptw_req_id = req_id_q;
  assign ptw_req_vpn = walk_q[req_id_q].vpn;
  assign ptw_req_mode = walk_q[req_id_q].sv48 ? SATP_SV48 : SATP_SV39;
  assign ptw_req_asid = walk_q[req_id_q].asid;
  assign ptw_req_root_ppn = walk_q[req_id_q].root;

  // Walker responses
  logic  resp_taken;
  logic  resp_install;
  vpn_t  resp_vpn;
  asid_t resp_asid;
  logic  resp_sv48;

  assign resp_taken = ptw_resp_valid && (walk_state_q[ptw_resp_id] == WALK_WAIT);
  assign resp_vpn = walk_q[ptw_resp_id].vpn;
  assign resp_asid = walk_q[ptw_resp_id].asid;
  assign resp_sv48 = walk_q[ptw_resp_id].sv48;
  assign resp_install = resp_taken && !walk_stale_q[ptw_resp_id] && !sfence_valid &&
      (ptw_fault_e'(ptw_resp_fault) == PTW_FAULT_NONE);

  assign demand_walk_done = resp_taken && (ptw_resp_id == 1'(DEMAND));

  always_comb begin
    demand_walk_fault = '0;
    demand_walk_fault.cause = EXC_INST_ACCESS;
    if (demand_walk_done && !walk_stale_q[DEMAND] && !sfence_valid) begin
      demand_walk_fault.valid = ptw_fault_e'(ptw_resp_fault) != PTW_FAULT_NONE;
      if (ptw_fault_e'(ptw_resp_fault) == PTW_FAULT_PAGE) demand_walk_fault.cause = EXC_INST_PAGE;
    end
  end

  // Walk slot states
  for (genvar s = 0; s < WALK_SLOTS; s++) begin : g_slot
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        walk_state_q[s] <= WALK_IDLE;
        walk_stale_q[s] <= 1'b0;
      end else begin
        case (walk_state_q[s])
          WALK_IDLE: begin
            if (walk_start[s]) walk_state_q[s] <= WALK_REQ;
          end
          WALK_REQ: begin
            if (req_accept && (int'(req_id_q) == s)) walk_state_q[s] <= WALK_WAIT;
          end
          WALK_WAIT: begin
            if (resp_taken && (int'(ptw_resp_id) == s)) walk_state_q[s] <= WALK_IDLE;
          end
          default: walk_state_q[s] <= WALK_IDLE;
        endcase

        // Mark a walk started in the sfence cycle stale too, since its lookup came first
        if (sfence_valid) walk_stale_q[s] <= 1'b1;
        else if (walk_start[s]) walk_stale_q[s] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (walk_start[s]) begin
        walk_q[s].vpn  <= walk_start_vpn[s];
        walk_q[s].asid <= satp_asid;
        walk_q[s].sv48 <= sv48;
        walk_q[s].root <= satp_ppn;
      end
    end
  end

  // Install over an entry that already holds the page, else a free one, else the victim
  logic                         same_page_any;
  entry_idx_t                   same_page_idx;
  logic                         free_any;
  entry_idx_t                   free_idx;
  entry_idx_t                   fill_idx;
  itlb_entry_t                  fill_entry;

  // Compare both walk slots with the entries ahead of the response, so that the response ID only
  // picks one of two finished results. This keeps the ID port off the 48 compares.
  entry_mask_t [WALK_SLOTS-1:0] slot_same_page;
  logic        [WALK_SLOTS-1:0] slot_same_any;
  entry_idx_t  [WALK_SLOTS-1:0] slot_same_idx;

  always_comb begin
    for (int s = 0; s < WALK_SLOTS; s++) begin
      slot_same_idx[s] = '0;
      for (int i = 0; i < ITLB_ENTRIES; i++) begin
        slot_same_page[s][i] = valid_q[i] && (entry_q[i].sv48 == walk_q[s].sv48) &&
            (entry_q[i].global_page || (entry_q[i].asid == walk_q[s].asid)) &&
            page_hit(entry_q[i].vpn, entry_q[i].level, walk_q[s].vpn);
        slot_same_idx[s] = slot_same_idx[s] |
            (entry_idx_t'(i) & {ITLB_IDX_W{slot_same_page[s][i]}});
      end
      slot_same_any[s] = slot_same_page[s] != '0;
    end
  end

  assign same_page_any = slot_same_any[ptw_resp_id];
  assign same_page_idx = slot_same_idx[ptw_resp_id];

  always_comb begin
    free_any = 1'b0;
    free_idx = '0;
    for (int i = ITLB_ENTRIES - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        free_any = 1'b1;
        free_idx = entry_idx_t'(i);
      end
    end
  end

  assign fill_idx = same_page_any ? same_page_idx : (free_any ? free_idx : plru_victim);

  always_comb begin
    fill_entry.vpn = resp_vpn;
    fill_entry.level = page_level_e'(ptw_resp_level);
    fill_entry.asid = resp_asid;
    fill_entry.global_page = ptw_resp_g;
    fill_entry.sv48 = resp_sv48;
    fill_entry.ppn = ptw_resp_ppn;
    fill_entry.user = ptw_resp_u;
    fill_entry.exec = ptw_resp_x;
  end

  // Entries that an sfence.vma removes
  entry_mask_t flush;

  always_comb begin
    for (int i = 0; i < ITLB_ENTRIES; i++) begin
      logic asid_ok;
      logic addr_ok;
      asid_ok = !sfence_asid_valid || (!entry_q[i].global_page && (entry_q[i].asid == sfence_asid));
      addr_ok = !sfence_addr_valid || page_hit(entry_q[i].vpn, entry_q[i].level, sfence_vpn);
      flush[i] = sfence_valid && asid_ok && addr_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      for (int i = 0; i < ITLB_ENTRIES; i++) begin
        if (flush[i]) valid_q[i] <= 1'b0;
        else if (resp_install && (fill_idx == entry_idx_t'(i))) valid_q[i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (resp_install) entry_q[fill_idx] <= fill_entry;
  end

  // Replacement: a fill touches its entry, else the registered line 0 hit
  logic       touch_q;
  entry_idx_t touch_idx_q;
  logic       touch;
  entry_idx_t touch_idx;

  always_comb begin
    touch = lookup_valid[0] && translate && (port_hit[0] != '0);
    touch_idx = '0;
    for (int i = 0; i < ITLB_ENTRIES; i++) begin
      touch_idx = touch_idx | (entry_idx_t'(i) & {ITLB_IDX_W{port_hit[0][i]}});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      touch_q <= 1'b0;
      touch_idx_q <= '0;
      plru_q <= '0;
    end else begin
      touch_q <= touch;
      touch_idx_q <= touch_idx;
      plru_q <= plru_next;
    end
  end

  lvf_plru #(
      .WAYS(ITLB_ENTRIES)
  ) u_plru (
      .state      (plru_q),
      .touch_valid(resp_install || touch_q),
      .touch_way  (resp_install ? fill_idx : touch_idx_q),
      .next_state (plru_next),
      .victim     (plru_victim)
  );

endmodule
