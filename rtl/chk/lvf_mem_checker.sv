// Memory side assertions

module lvf_mem_checker
  import lvf_pkg::*;
  import lvf_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // IFU port
    input logic                         req_valid,
    input logic                         req_ready,
    input ftq_ptr_t                     req_ptr,
    input logic                         resp_valid,
    input logic                         resp_ready,
    input ftq_ptr_t                     resp_ptr,
    input vaddr_t                       resp_vaddr,
    input logic       [WINDOW_BITS-1:0] resp_data,
    input logic       [            1:0] resp_exc_valid,
    input exc_cause_e [            1:0] resp_exc_cause,
    input logic                         kill_valid,
    input logic                         kill_all,
    input ftq_ptr_t                     kill_ptr,

    // Page walker
    input logic        ptw_req_valid,
    input logic        ptw_req_ready,
    input logic        ptw_req_id,
    input logic [35:0] ptw_req_vpn,
    input logic [ 3:0] ptw_req_mode,
    input logic [15:0] ptw_req_asid,
    input logic [43:0] ptw_req_root_ppn,
    input logic        ptw_resp_valid,
    input logic        ptw_resp_id,

    // AXI read channels
    input logic        axi_arvalid,
    input logic        axi_arready,
    input logic [ 1:0] axi_arid,
    input logic [47:0] axi_araddr,
    input logic [ 7:0] axi_arlen,
    input logic [ 2:0] axi_arsize,
    input logic [ 1:0] axi_arburst,
    input logic [ 3:0] axi_arcache,
    input logic [ 2:0] axi_arprot,
    input logic        axi_rvalid,
    input logic        axi_rready,
    input logic [ 1:0] axi_rid,
    input logic        axi_rlast,

    // Internal state
    input mshr_state_e [     MSHRS-1:0]                   mshr_state,
    input mshr_key_t   [     MSHRS-1:0]                   mshr_key,
    input logic        [     MSHRS-1:0]                   mshr_drop,
    input logic                                           mshr_pf_alloc,
    input logic        [       LINES:0][       MSHRS-1:0] mshr_alloc,
    input logic        [ITLB_PORTS-1:0]                   itlb_port_valid,
    input logic                                           itlb_translate,
    input logic        [ITLB_PORTS-1:0][ITLB_ENTRIES-1:0] itlb_port_hit,
    input logic                                           cache_f2_valid,
    input logic        [     LINES-1:0][  CACHE_WAYS-1:0] cache_hit_ways,
    input logic        [  RQ_DEPTH-1:0]                   rq_valid,
    input logic        [  RQ_DEPTH-1:0]                   rq_killed,
    input logic        [  RQ_DEPTH-1:0]                   rq_dead,
    input rq_idx_t                                        rq_head,
    input logic        [RQ_COUNT_W-1:0]                   rq_count,
    input logic        [  RQ_DEPTH-1:0]                   rq_pending,
    input logic        [  RQ_DEPTH-1:0]                   rq_served,
    input ftq_ptr_t    [  RQ_DEPTH-1:0]                   rq_ptr,
    input logic                                           f2_parked,
    input logic                                           f2_served,
    input logic        [     LINES-1:0]                   f2_fill_want,
    input logic                                           f2_walk_want,
    input logic                                           f2_act,
    input logic                                           uop_valid,
    input ftq_ptr_t                                       uop_ptr,
    input logic                                           uop_hit,
    input logic                                           served_leave,
    input ftq_ptr_t                                       served_leave_ptr,

    // Prefetcher
    input logic cfg_prefetch,
    input logic pf_req_valid,
    input logic pf_req_ready,
    input logic pf_tlb_valid,
    input logic pf_walk_valid,
    input logic pf_walk_ready,
    input logic pf_p1_valid,
    input logic pf_p1_walked,
    input logic pf_p3_valid,
    input logic pf_mshr_valid,
    input logic pf_probe_read,
    input logic f1_valid,
    input logic f2_oldest,
    input logic fill_valid,
    input logic lookup_parity,
    input logic parity_error,
    input logic event_prefetch
);

  // Outputs held low in reset
  always_comb begin
    if (!rst_n) begin
      assert (!axi_arvalid && !axi_rready && !ptw_req_valid && !req_ready && !resp_valid)
      else $error("memory side drives a transfer in reset");
    end
  end

  // AXI address channel
  property ar_held;
    @(posedge clk) disable iff (!rst_n) axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
        axi_arid
    ) && $stable(
        axi_araddr
    ) && $stable(
        axi_arprot
    );
  endproperty
  assert property (ar_held)
  else $error("ARVALID dropped or AR payload changed before ARREADY");

  property ar_fields;
    @(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> (axi_arlen == AXI_LEN_LINE) && (axi_arsize == AXI_SIZE_32B) &&
        (axi_arburst == AXI_BURST_INCR) && (axi_arcache == AXI_CACHE_WB_ALLOC) &&
        (axi_araddr[LINE_OFFSET_W-1:0] == '0) && axi_arprot[2] && !axi_arprot[1];
  endproperty
  assert property (ar_fields)
  else $error("AR burst fields are not a two-beat line read");

  property rready_high;
    @(posedge clk) rst_n |-> axi_rready;
  endproperty
  assert property (rready_high)
  else $error("RREADY low out of reset");

  // Outstanding reads per ID, cleared by the last beat
  logic [MSHRS-1:0] axi_busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi_busy_q <= '0;
    end else begin
      for (int id = 0; id < MSHRS; id++) begin
        if (axi_arvalid && axi_arready && (axi_arid == 2'(id))) axi_busy_q[id] <= 1'b1;
        else if (axi_rvalid && axi_rready && axi_rlast && (axi_rid == 2'(id)))
          axi_busy_q[id] <= 1'b0;
      end
    end
  end

  property ar_one_per_id;
    @(posedge clk) disable iff (!rst_n) axi_arvalid && axi_arready |-> !axi_busy_q[axi_arid];
  endproperty
  assert property (ar_one_per_id)
  else $error("second AXI read issued on a busy ID");

  // Each outstanding read belongs to exactly the MSHR waiting for data
  for (genvar m = 0; m < MSHRS; m++) begin : g_mshr
    property mshr_matches_axi;
      @(posedge clk) disable iff (!rst_n) axi_busy_q[m] == (mshr_state[m] == MSHR_DATA);
    endproperty
    assert property (mshr_matches_axi)
    else $error("MSHR %0d state disagrees with its outstanding AXI read", m);
  end

  // A parked or served request starts no miss and is never answered
  property parked_quiet;
    @(posedge clk) disable iff (!rst_n)
    cache_f2_valid && (f2_parked || f2_served) |-> f2_fill_want == '0 && !f2_walk_want && !f2_act;
  endproperty
  assert property (parked_quiet)
  else $error("parked or served request started a miss or acted on its lookup");

  property served_silent;
    @(posedge clk) disable iff (!rst_n) resp_valid |-> !f2_served;
  endproperty
  assert property (served_silent)
  else $error("served request answered");

  // Every live request older than a hit was served too, so the queue drops them in order
  logic hit_behind_live;

  always_comb begin
    hit_behind_live = 1'b0;
    for (int i = 0; i < RQ_DEPTH; i++) begin
      if (uop_valid && uop_hit && rq_valid[i] && !rq_dead[i] && !rq_killed[i] && ftq_younger(
              uop_ptr, rq_ptr[i]
          ) && !rq_served[i]) begin
        hit_behind_live = 1'b1;
      end
    end
  end

  property hit_in_order;
    @(posedge clk) disable iff (!rst_n) !hit_behind_live;
  endproperty
  assert property (hit_in_order)
  else $error("micro-op hit reported behind a live request that was not served");

  // Only a request with a lookup waits for a decision
  property pending_needs_valid;
    @(posedge clk) disable iff (!rst_n) ((rq_pending | rq_served) & ~rq_valid) == '0;
  endproperty
  assert property (pending_needs_valid)
  else $error("decision state on a free queue entry");

  // No line twice among live MSHRs
  logic mshr_duplicate;

  always_comb begin
    mshr_duplicate = 1'b0;
    for (int a = 0; a < MSHRS; a++) begin
      for (int b = a + 1; b < MSHRS; b++) begin
        if ((mshr_state[a] != MSHR_IDLE) && (mshr_state[b] != MSHR_IDLE) && !mshr_drop[a] &&
            !mshr_drop[b] && (mshr_key[a] == mshr_key[b])) begin
          mshr_duplicate = 1'b1;
        end
      end
    end
  end

  property mshr_unique;
    @(posedge clk) disable iff (!rst_n) !mshr_duplicate;
  endproperty
  assert property (mshr_unique)
  else $error("two live MSHRs hold the same line");

  // A prefetch leaves two MSHRs free
  logic [2:0] free_after;

  always_comb begin
    free_after = '0;
    for (int m = 0; m < MSHRS; m++) begin
      logic taken;
      taken = 1'b0;
      for (int a = 0; a <= LINES; a++) taken = taken || mshr_alloc[a][m];
      free_after = free_after + 3'((mshr_state[m] == MSHR_IDLE) && !taken);
    end
  end

  property prefetch_reserve;
    @(posedge clk) disable iff (!rst_n) mshr_pf_alloc |-> free_after >= 3'(MSHR_PREFETCH_RESERVE);
  endproperty
  assert property (prefetch_reserve)
  else $error("prefetch took one of the last two MSHRs");

  // Page walker request
  property ptw_held;
    @(posedge clk) disable iff (!rst_n)
    ptw_req_valid && !ptw_req_ready |=> ptw_req_valid && $stable(
        ptw_req_id
    ) && $stable(
        ptw_req_vpn
    ) && $stable(
        ptw_req_mode
    ) && $stable(
        ptw_req_asid
    ) && $stable(
        ptw_req_root_ppn
    );
  endproperty
  assert property (ptw_held)
  else $error("walker request dropped or changed before ready");

  logic [WALK_SLOTS-1:0] walk_busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_busy_q <= '0;
    end else begin
      for (int id = 0; id < WALK_SLOTS; id++) begin
        if (ptw_req_valid && ptw_req_ready && (ptw_req_id == 1'(id))) walk_busy_q[id] <= 1'b1;
        else if (ptw_resp_valid && (ptw_resp_id == 1'(id))) walk_busy_q[id] <= 1'b0;
      end
    end
  end

  property ptw_one_per_id;
    @(posedge clk) disable iff (!rst_n) ptw_req_valid && ptw_req_ready |-> !walk_busy_q[ptw_req_id];
  endproperty
  assert property (ptw_one_per_id)
  else $error("second walk issued on a busy ID");

  // IFU requests: answered in order, never after a kill
  localparam int unsigned ORDER_DEPTH = 8;

  ftq_ptr_t [ORDER_DEPTH-1:0] order_q;
  logic     [            3:0] order_count_q;
  logic     [            3:0] kept;

  always_comb begin
    kept = order_count_q;
    if (kill_all) begin
      kept = '0;
    end else if (kill_valid) begin
      for (int i = ORDER_DEPTH - 1; i >= 0; i--) begin
        if ((4'(i) < order_count_q) && ftq_younger(order_q[i], kill_ptr)) kept = 4'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_count_q <= '0;
    end else begin
      logic [3:0] count;
      count = kept;
      if ((resp_valid && resp_ready) || served_leave) begin
        for (int i = 0; i < ORDER_DEPTH - 1; i++) order_q[i] <= order_q[i+1];
        count = count - 4'd1;
        if (req_valid && req_ready) order_q[count] <= req_ptr;
      end else if (req_valid && req_ready) begin
        order_q[count] <= req_ptr;
      end
      order_count_q <= count + 4'(req_valid && req_ready);
    end
  end

  property answer_in_order;
    @(posedge clk) disable iff (!rst_n) resp_valid |-> (kept != '0) && (resp_ptr == order_q[0]);
  endproperty
  assert property (answer_in_order)
  else $error("response out of order or for a killed request");

  // A served request leaves without a response, in the same order
  property served_in_order;
    @(posedge clk) disable iff (!rst_n)
    served_leave |-> !resp_valid && (kept != '0) && (served_leave_ptr == order_q[0]);
  endproperty
  assert property (served_in_order)
  else $error("served request left out of order");

  property queue_bound;
    @(posedge clk) disable iff (!rst_n) order_count_q <= 4'(RQ_DEPTH);
  endproperty
  assert property (queue_bound)
  else $error("more requests accepted than the queue holds");

  // A held response does not change until it transfers or is killed
  logic resp_killed;

  assign resp_killed = kill_all || (kill_valid && ftq_younger(resp_ptr, kill_ptr));

  property resp_held;
    @(posedge clk) disable iff (!rst_n)
    resp_valid && !resp_ready && !resp_killed
    |=> resp_killed || (resp_valid && $stable(
        resp_ptr
    ) && $stable(
        resp_vaddr
    ) && $stable(
        resp_data
    ) && $stable(
        resp_exc_valid
    ) && $stable(
        resp_exc_cause
    ));
  endproperty
  assert property (resp_held)
  else $error("response changed while held");

  property ready_after_init;
    @(posedge clk) disable iff (!rst_n) !init_done |-> !req_ready;
  endproperty
  assert property (ready_after_init)
  else $error("request accepted before initialization finished");

  // Request queue: contiguous from the head, and kills remove only its youngest requests
  logic rq_contiguous;
  logic rq_suffix;

  always_comb begin
    logic seen_kill;
    rq_contiguous = 1'b1;
    rq_suffix = 1'b1;
    seen_kill = 1'b0;
    for (int k = 0; k < RQ_DEPTH; k++) begin
      rq_idx_t i;
      i = rq_head + rq_idx_t'(k);
      if (rq_valid[i] != (k < int'(rq_count))) rq_contiguous = 1'b0;
      if (rq_valid[i] && !rq_killed[i] && !rq_dead[i] && seen_kill) rq_suffix = 1'b0;
      if (rq_killed[i] || rq_dead[i]) seen_kill = 1'b1;
    end
  end

  property rq_order;
    @(posedge clk) disable iff (!rst_n) rq_contiguous && rq_suffix;
  endproperty
  assert property (rq_order)
  else $error("request queue not contiguous, or a kill left a younger request");

  // A killed request is marked in its kill cycle and gone in the next one
  for (genvar i = 0; i < RQ_DEPTH; i++) begin : g_rq_entry
    property rq_dead_once;
      @(posedge clk) disable iff (!rst_n) rq_dead[i] |-> rq_valid[i] && !rq_killed[i];
    endproperty
    assert property (rq_dead_once)
    else $error("request queue entry %0d marked killed while empty or killed again", i);

    property rq_killed_marked;
      @(posedge clk) disable iff (!rst_n) rq_killed[i] |=> rq_dead[i];
    endproperty
    assert property (rq_killed_marked)
    else $error("killed request queue entry %0d not marked in the next cycle", i);
  end

  // Prefetcher: enable, walk wait, probe slots and events
  property pf_ready_rules;
    @(posedge clk) pf_req_valid && pf_req_ready |-> rst_n && init_done && cfg_prefetch;
  endproperty
  assert property (pf_ready_rules)
  else $error("prefetch request taken in reset, before init_done or while disabled");

  property pf_disabled_quiet;
    @(posedge clk) disable iff (!rst_n)
    !cfg_prefetch |-> !pf_tlb_valid && !pf_walk_valid && !pf_mshr_valid;
  endproperty
  assert property (pf_disabled_quiet)
  else $error("prefetcher active while disabled");

  property pf_walk_own;
    @(posedge clk) disable iff (!rst_n) pf_walk_valid |-> pf_walk_ready && !pf_p1_walked;
  endproperty
  assert property (pf_walk_own)
  else $error("prefetch walk started while busy, or twice for one prefetch");

  property pf_probe_free;
    @(posedge clk) disable iff (!rst_n)
    pf_probe_read |-> pf_p1_valid && !f1_valid && !f2_oldest && !fill_valid && init_done;
  endproperty
  assert property (pf_probe_free)
  else $error("prefetch probe took the tag arrays from F1 or a fill");

  property pf_event;
    @(posedge clk) disable iff (!rst_n) event_prefetch == mshr_pf_alloc;
  endproperty
  assert property (pf_event)
  else $error("prefetch event differs from the prefetch allocation");

  property pf_alloc_apart;
    @(posedge clk) disable iff (!rst_n) (mshr_alloc[LINES] & (mshr_alloc[0] | mshr_alloc[1])) == '0;
  endproperty
  assert property (pf_alloc_apart)
  else $error("prefetch and demand miss took the same MSHR");

  property pf_alloc_new_line;
    @(posedge clk) disable iff (!rst_n) mshr_pf_alloc |-> pf_p3_valid && cfg_prefetch && $onehot(
        mshr_alloc[LINES]
    );
  endproperty
  assert property (pf_alloc_new_line)
  else $error("prefetch allocation without a prefetch in P3");

  // Parity events only after a lookup left F2
  property parity_after_lookup;
    @(posedge clk) disable iff (!rst_n) parity_error |-> $past(
        lookup_parity
    );
  endproperty
  assert property (parity_after_lookup)
  else $error("parity event without a lookup that found an error");

  // Single matches in the ITLB and the cache
  for (genvar p = 0; p < ITLB_PORTS; p++) begin : g_itlb_port
    property itlb_single;
      @(posedge clk) disable iff (!rst_n) itlb_port_valid[p] && itlb_translate |-> $onehot0(
          itlb_port_hit[p]
      );
    endproperty
    assert property (itlb_single)
    else $error("several ITLB entries match lookup port %0d", p);
  end

  for (genvar l = 0; l < LINES; l++) begin : g_cache_line
    property cache_single;
      @(posedge clk) disable iff (!rst_n) cache_f2_valid |-> $onehot0(
          cache_hit_ways[l]
      );
    endproperty
    assert property (cache_single)
    else $error("several ways hit line %0d", l);
  end

endmodule
