// Lavenham-FE top-level testbench



module tb;
  import lvf_tb_pkg::*;

  logic                  clk = 0;
  logic                  rst_n = 0;
  logic [63:0]           boot_pc = '0;

  logic [7:0]            dlv_valid;
  logic                  dlv_ready;
  logic [7:0][63:0]      dlv_pc;
  logic [7:0][31:0]      dlv_inst;
  logic [7:0][31:0]      dlv_raw;
  logic [7:0]            dlv_rvc;
  logic [7:0][1:0]       dlv_fusion;
  logic [7:0][31:0]      dlv_inst2;
  logic [7:0][31:0]      dlv_raw2;
  logic [7:0]            dlv_rvc2;
  logic [7:0][6:0]       dlv_ftq_ptr;
  logic [7:0][3:0]       dlv_ftq_offset;
  logic [7:0]            dlv_exc_valid;
  logic [7:0][3:0]       dlv_exc_cause;
  logic [7:0]            dlv_exc_second_half;

  logic                  rd_valid;
  logic                  rd_kind;
  logic [6:0]            rd_ftq_ptr;
  logic [3:0]            rd_ftq_offset;
  logic [63:0]           rd_target;
  logic                  rd_taken;
  logic                  rd_fence_i;
  logic                  rd_sfence_valid;
  logic                  rd_sfence_addr_valid;
  logic                  rd_sfence_asid_valid;
  logic [63:0]           rd_sfence_addr;
  logic [15:0]           rd_sfence_asid;
  logic [1:0]            rd_priv;
  logic [3:0]            rd_satp_mode;
  logic [15:0]           rd_satp_asid;
  logic [43:0]           rd_satp_ppn;
  logic [15:0][7:0]      rd_pmpcfg;
  logic [15:0][53:0]     rd_pmpaddr;

  logic [7:0]            cm_valid;
  logic [7:0][6:0]       cm_ftq_ptr;
  logic [7:0][3:0]       cm_ftq_offset;

  logic [3:0][5:0]       pcr_ftq_idx;
  logic [3:0][63:0]      pcr_start_pc;
  logic [3:0]            pcr_taken_valid;
  logic [3:0][3:0]       pcr_taken_offset;
  logic [3:0][63:0]      pcr_next_pc;

  logic                  ptw_req_valid;
  logic                  ptw_req_ready;
  logic                  ptw_req_id;
  logic [35:0]           ptw_req_vpn;
  logic [3:0]            ptw_req_mode;
  logic [15:0]           ptw_req_asid;
  logic [43:0]           ptw_req_root_ppn;
  logic                  ptw_resp_valid;
  logic                  ptw_resp_id;
  logic [35:0]           ptw_resp_ppn;
  logic [1:0]            ptw_resp_level;
  logic                  ptw_resp_x;
  logic                  ptw_resp_u;
  logic                  ptw_resp_g;
  logic [1:0]            ptw_resp_fault;

  logic                  axi_arvalid;
  logic                  axi_arready;
  logic [1:0]            axi_arid;
  logic [47:0]           axi_araddr;
  logic [7:0]            axi_arlen;
  logic [2:0]            axi_arsize;
  logic [1:0]            axi_arburst;
  logic [3:0]            axi_arcache;
  logic [2:0]            axi_arprot;
  logic                  axi_rvalid;
  logic                  axi_rready;
  logic [1:0]            axi_rid;
  logic [255:0]          axi_rdata;
  logic [1:0]            axi_rresp;
  logic                  axi_rlast;

  logic                  apb_psel;
  logic                  apb_penable;
  logic                  apb_pwrite;
  logic [11:0]           apb_paddr;
  logic [31:0]           apb_pwdata;
  logic [3:0]            apb_pstrb;
  logic [31:0]           apb_prdata;
  logic                  apb_pready;
  logic                  apb_pslverr;

  always #5 clk = ~clk;

  lvf_top dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .boot_pc             (boot_pc),
      .dlv_valid           (dlv_valid),
      .dlv_ready           (dlv_ready),
      .dlv_pc              (dlv_pc),
      .dlv_inst            (dlv_inst),
      .dlv_raw             (dlv_raw),
      .dlv_rvc             (dlv_rvc),
      .dlv_fusion          (dlv_fusion),
      .dlv_inst2           (dlv_inst2),
      .dlv_raw2            (dlv_raw2),
      .dlv_rvc2            (dlv_rvc2),
      .dlv_ftq_ptr         (dlv_ftq_ptr),
      .dlv_ftq_offset      (dlv_ftq_offset),
      .dlv_exc_valid       (dlv_exc_valid),
      .dlv_exc_cause       (dlv_exc_cause),
      .dlv_exc_second_half (dlv_exc_second_half),
      .rd_valid            (rd_valid),
      .rd_kind             (rd_kind),
      .rd_ftq_ptr          (rd_ftq_ptr),
      .rd_ftq_offset       (rd_ftq_offset),
      .rd_target           (rd_target),
      .rd_taken            (rd_taken),
      .rd_fence_i          (rd_fence_i),
      .rd_sfence_valid     (rd_sfence_valid),
      .rd_sfence_addr_valid(rd_sfence_addr_valid),
      .rd_sfence_asid_valid(rd_sfence_asid_valid),
      .rd_sfence_addr      (rd_sfence_addr),
      .rd_sfence_asid      (rd_sfence_asid),
      .rd_priv             (rd_priv),
      .rd_satp_mode        (rd_satp_mode),
      .rd_satp_asid        (rd_satp_asid),
      .rd_satp_ppn         (rd_satp_ppn),
      .rd_pmpcfg           (rd_pmpcfg),
      .rd_pmpaddr          (rd_pmpaddr),
      .cm_valid            (cm_valid),
      .cm_ftq_ptr          (cm_ftq_ptr),
      .cm_ftq_offset       (cm_ftq_offset),
      .pcr_ftq_idx         (pcr_ftq_idx),
      .pcr_start_pc        (pcr_start_pc),
      .pcr_taken_valid     (pcr_taken_valid),
      .pcr_taken_offset    (pcr_taken_offset),
      .pcr_next_pc         (pcr_next_pc),
      .ptw_req_valid       (ptw_req_valid),
      .ptw_req_ready       (ptw_req_ready),
      .ptw_req_id          (ptw_req_id),
      .ptw_req_vpn         (ptw_req_vpn),
      .ptw_req_mode        (ptw_req_mode),
      .ptw_req_asid        (ptw_req_asid),
      .ptw_req_root_ppn    (ptw_req_root_ppn),
      .ptw_resp_valid      (ptw_resp_valid),
      .ptw_resp_id         (ptw_resp_id),
      .ptw_resp_ppn        (ptw_resp_ppn),
      .ptw_resp_level      (ptw_resp_level),
      .ptw_resp_x          (ptw_resp_x),
      .ptw_resp_u          (ptw_resp_u),
      .ptw_resp_g          (ptw_resp_g),
      .ptw_resp_fault      (ptw_resp_fault),
      .axi_arvalid         (axi_arvalid),
      .axi_arready         (axi_arready),
      .axi_arid            (axi_arid),
      .axi_araddr          (axi_araddr),
      .axi_arlen           (axi_arlen),
      .axi_arsize          (axi_arsize),
      .axi_arburst         (axi_arburst),
      .axi_arcache         (axi_arcache),
      .axi_arprot          (axi_arprot),
      .axi_rvalid          (axi_rvalid),
      .axi_rready          (axi_rready),
      .axi_rid             (axi_rid),
      .axi_rdata           (axi_rdata),
      .axi_rresp           (axi_rresp),
      .axi_rlast           (axi_rlast),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr)
  );

  // Micro-op hit events, for the latency of redirects to hot targets. A
  // synthesized netlist does not name them, so it measures no hit latency.
  logic uop_hit;
`ifdef LVF_TB_NETLIST
  assign uop_hit = 1'b0;
`else
  assign uop_hit = dut.uop_events.hit;
`endif

  lvf_tb_backend backend (.*);

  lvf_tb_latency latency ();

  lvf_tb_evict evict (.*);

  lvf_tb_axi l2 (.*);

  lvf_tb_walker walker (.*);

  lvf_tb_counters counters (.*);

  lvf_tb_prefetch prefetch (.*);

  lvf_tb_apb apb (.*);

  lvf_tb_reach reach (.*);

  lvf_tb_parity parity (.*);

  lvf_tb_uop uop (.*);

  lvf_tb_ras ras (.*);

  lvf_tb_train train (.*);

  // Knobs
  string       elf_path;
  string       trace_path;
  string       measure = "";
  int          verbosity = 0;
  int unsigned max_cycles = 2_000_000;
  int unsigned watchdog = 20_000;
  int unsigned ctrl_value = CTRL_RESET;
  int unsigned ctrl_toggle_permille = 0;
  bit          ctrl_toggle_fusion = 0;
  int unsigned reset_after_ops = 0;
  int unsigned resets = 0;
  int unsigned warmup_items = 0;
  real         bench_min = 0.0;
  int unsigned latency_limit = 0;
  int unsigned latency_miss_limit = 0;
  int unsigned latency_miss_min = 0;
  real         mispredict_limit = 0.0;
  real         mispredict_min = 0.0;
  string       direction_labels = "";
  real         return_limit = 0.0;
  real         indirect_max = 100.0;
  real         indirect_min = 0.0;
  bit          register_test = 0;

  localparam int PROGRESS_ITEMS = 5_000;
  int          progress_next = PROGRESS_ITEMS;

  longint      cycle = 0;
  longint      reset_release_cycle = 0;
  longint      init_zero_cycle = 0;
  longint      first_valid_cycle = -1;
  bit          running = 0;

  always @(posedge clk) cycle++;

  // Count the blocks that enter the check stage from each path in the benchmark window
  longint bench_uop_blocks = 0;
  longint bench_cache_blocks = 0;

  // Read the micro-op hits and cache blocks from the design's own signals,
  // which a synthesized netlist does not name
`ifndef LVF_TB_NETLIST
  always @(posedge clk) begin
    if (rst_n && backend.bench_first_cycle >= 0 && backend.bench_iteration <= 13) begin
      if (dut.uop_events.hit) bench_uop_blocks++;
      if (dut.u_ifu.f4_move) bench_cache_blocks++;
    end
  end
`endif

  // Peers are quiet in reset, and requests hold until accepted
  always @(posedge clk) begin
    if (!rst_n && cycle > 1 && !$past(rst_n)) begin
      if (dlv_valid != 0 || axi_arvalid || axi_rready || ptw_req_valid || apb_pready)
        tb_error($sformatf("tb: port active in reset: dlv_valid %b arvalid %b rready %b ptw %b pready %b",
                           dlv_valid, axi_arvalid, axi_rready, ptw_req_valid, apb_pready));
    end
    if (rst_n && $past(rst_n) && cycle > 2 && !axi_rready) tb_error("tb: axi_rready low out of reset");
  end

  property request_held(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty

  assert property (request_held(axi_arvalid, axi_arready, {axi_arid, axi_araddr, axi_arprot}))
  else tb_error("tb: AXI read request withdrawn or changed before it was accepted");

  assert property (request_held(ptw_req_valid, ptw_req_ready,
                                {ptw_req_id, ptw_req_vpn, ptw_req_mode, ptw_req_asid, ptw_req_root_ppn}))
  else tb_error("tb: walk request withdrawn or changed before it was accepted");

  // Write CTRL and tell the model
  task automatic write_ctrl(int unsigned value);
    bit slverr;
    apb.write(REG_CTRL, value, 4'hF, slverr);
    if (slverr) tb_error("tb: CTRL write answered with PSLVERR");
    lvf_set_ctrl(int'(value));
  endtask

  // Reset, with an APB access in the first cycle after it ends
  task automatic reset_block(int unsigned cycles);
    logic [31:0] data;
    bit slverr;
    rst_n <= 0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1;
    reset_release_cycle = cycle + 1;
    apb.read(REG_STATUS, data, slverr);
    if (data[0] || slverr) tb_error($sformatf("tb: STATUS %h (error %0d) right after reset, expected 0", data, slverr));
    init_zero_cycle = cycle;
    apb.read(REG_ID, data, slverr);
    if (data != ID_VALUE || slverr) tb_error($sformatf("tb: ID reads %h, expected %h", data, ID_VALUE));
    // Write CTRL whenever the test names it, because the block's reset value
    // can hold enables that CTRL_RESET does not know
    if (ctrl_value != CTRL_RESET || $test$plusargs("ctrl=")) write_ctrl(ctrl_value);

    // Wait for initialization, which has a bound
    forever begin
      apb.read(REG_STATUS, data, slverr);
      if (data[0]) break;
      init_zero_cycle = cycle;
      if (cycle - reset_release_cycle > INIT_CYCLES_MAX + 8) begin
        tb_error($sformatf("tb: STATUS.INIT_DONE still 0 after %0d cycles", cycle - reset_release_cycle));
        break;
      end
    end
    if (first_valid_cycle >= 0 && first_valid_cycle < init_zero_cycle - 1)
      tb_error($sformatf("tb: op delivered at cycle %0d, before STATUS.INIT_DONE read 1", first_valid_cycle));
    if (verbosity > 0) $display("tb: initialization took %0d cycles", cycle - reset_release_cycle);
  endtask

  // Register map, access rules and byte strobes
  task automatic check_registers();
    logic [31:0] data;
    bit slverr;
    apb.read(REG_VERSION, data, slverr);
    if (data != VERSION_VALUE || slverr) tb_error($sformatf("tb: VERSION reads %h", data));
    apb.read(REG_CTRL, data, slverr);
    if (data != ctrl_value || slverr) tb_error($sformatf("tb: CTRL reads %h, expected %h", data, ctrl_value));
    apb.write(REG_CTRL, 32'hFFFF_FE55, 4'h1, slverr);
    apb.read(REG_CTRL, data, slverr);
    if (data != ((ctrl_value & 32'hFFFF_FF00) | 32'h55))
      tb_error($sformatf("tb: CTRL reads %h after a byte 0 write of 55", data));
    apb.write(REG_CTRL, 32'hFFFF_FFFF, 4'hF, slverr);
    apb.read(REG_CTRL, data, slverr);
    if (data != 32'h3FF) tb_error($sformatf("tb: CTRL reads %h after writing all ones, expected 3ff", data));
    apb.write(REG_ID, 32'h0, 4'hF, slverr);
    if (!slverr) tb_error("tb: write to ID without PSLVERR");
    apb.read(REG_ID, data, slverr);
    if (data != ID_VALUE) tb_error("tb: ID changed by a write");
    apb.read(REG_STATUS, data, slverr);
    if (data != 32'h1 || slverr) tb_error($sformatf("tb: STATUS reads %h, error %0d", data, slverr));
    apb.read(REG_PARITY_ERRORS, data, slverr);
    if (data != 0 || slverr) tb_error($sformatf("tb: PARITY_ERRORS reads %h, error %0d", data, slverr));
    apb.write(REG_PARITY_ERRORS, 32'h5, 4'hF, slverr);
    if (!slverr) tb_error("tb: write to PARITY_ERRORS without PSLVERR");
    apb.read(REG_PARITY_ERRORS, data, slverr);
    if (data != 0) tb_error($sformatf("tb: PARITY_ERRORS reads %h after a write", data));
    apb.read(12'h7F0, data, slverr);
    if (data != 0 || !slverr) tb_error($sformatf("tb: unmapped read gives %h, error %0d", data, slverr));
    apb.write(12'h7F0, 32'h1234, 4'hF, slverr);
    if (!slverr) tb_error("tb: unmapped write without PSLVERR");
    write_ctrl(ctrl_value);
  endtask

  // Print the mispredictions of one labelled branch after warm-up
  task automatic report_branch(string label, string name);
    longint pc = lvf_symbol(name);
    longint count, mispredicts;
    if (pc == 0) begin
      tb_error($sformatf("measure: the program has no symbol %s", name));
      return;
    end
    lvf_pc_stats(pc, count, mispredicts);
    if (count == 0) begin
      tb_error($sformatf("measure: %s (%s) was never resolved after warm-up", label, name));
      return;
    end
    $display("measure: %-14s %6.2f%% of %0d resolutions mispredicted", label,
             100.0 * real'(mispredicts) / real'(count), count);
  endtask

  // Print the branches labelled PREFIX_1, PREFIX_2 and on for each prefix of a colon-separated list
  task automatic report_labels(string prefixes);
    string prefix = "";
    for (int position = 0; position <= prefixes.len(); position++) begin
      if (position < prefixes.len() && prefixes[position] != ":") begin
        prefix = {prefix, string'(prefixes[position])};
        continue;
      end
      if (lvf_symbol({prefix, "_1"}) == 0) tb_error($sformatf("measure: the program has no symbol %s_1", prefix));
      for (int index = 1; lvf_symbol($sformatf("%s_%0d", prefix, index)) != 0; index++)
        report_branch($sformatf("%s %0d", prefix, index), $sformatf("%s_%0d", prefix, index));
      prefix = "";
    end
  endtask

  // Print the rate of each pattern class of the direction program
  task automatic report_direction_classes();
    if (direction_labels != "") begin
      report_labels(direction_labels);
      return;
    end
    for (int period = 1; period <= 16; period++)
      report_branch($sformatf("period %0d", period), $sformatf("direction_period_%0d", period));
    for (int pattern = 1; pattern <= 3; pattern++)
      report_branch($sformatf("correlated %0d", pattern), $sformatf("direction_correlated_%0d", pattern));
  endtask

  // Returns of a chain of 40 calls: the 32 deepest are held by the stack
  task automatic report_chain();
    longint held_count = 0, held_mispredicts = 0, lost_count = 0, lost_mispredicts = 0;
    for (int level = 1; level <= 40; level++) begin
      longint pc = lvf_symbol($sformatf("chain_return_%0d", level));
      longint count, mispredicts;
      if (pc == 0) begin
        tb_error($sformatf("measure: the program has no symbol chain_return_%0d", level));
        return;
      end
      lvf_pc_stats(pc, count, mispredicts);
      if (level > 8) begin
        held_count += count;
        held_mispredicts += mispredicts;
      end else begin
        lost_count += count;
        lost_mispredicts += mispredicts;
      end
    end
    $display("measure: chain returns at levels 9 to 40: %0d of %0d mispredicted, target 0", held_mispredicts,
             held_count);
    $display("measure: chain returns at levels 1 to 8, past the 32 kept calls: %0d of %0d mispredicted",
             lost_mispredicts, lost_count);
    if (held_count == 0) tb_error("measure: no chain return after warm-up");
    if (held_mispredicts != 0) tb_error("measure: a return held by the stack was mispredicted");
  endtask

  // Redirects whose target missed the micro-op cache and hit the instruction cache
  task automatic report_latency_misses();
    if (latency_miss_limit == 0 || latency_miss_min == 0) begin
      tb_error("measure: micro-op misses need +latency_miss_limit and +latency_miss_min");
      return;
    end
    if (backend.latency_misses.count == 0) begin
      $display("measure: micro-op miss, cache hit: no redirect, %0d left out after an L2 read",
               backend.latency_miss_l2);
    end else begin
      $display("measure: micro-op miss, cache hit: %s, target at most %0d", backend.latency_misses.summary(1),
               latency_miss_limit);
      $display("measure:   redirects by cycles%s", backend.latency_misses.histogram_text());
      $display("measure: micro-op miss, %0d redirects left out after an L2 read of the target's window",
               backend.latency_miss_l2);
    end
    if (backend.latency_misses.count < latency_miss_min)
      tb_error($sformatf("measure: %0d micro-op misses with a cache hit measured, expected at least %0d",
                         backend.latency_misses.count, latency_miss_min));
    if (backend.latency_misses.worst > latency_miss_limit) tb_error("measure: micro-op miss, cache hit above target");
  endtask

  // Report a measured figure against its target
  task automatic report_figures();
    if (measure == "bench" || measure == "bench_uop") begin
      real ops_per_cycle;
      string path = measure == "bench" ? "micro-op cache disabled" : "micro-op cache enabled";
      if (backend.bench_iteration < 14 || backend.bench_first_cycle < 0) begin
        tb_error($sformatf("measure: benchmark window incomplete, %0d iterations seen", backend.bench_iteration));
      end else begin
        ops_per_cycle = real'(backend.bench_ops) / real'(backend.bench_last_cycle - backend.bench_first_cycle + 1);
        $display("measure: %s: %.2f ops per cycle (%0d ops in %0d cycles, iterations 4 to 13), target at least %.1f",
                 path, ops_per_cycle, backend.bench_ops, backend.bench_last_cycle - backend.bench_first_cycle + 1,
                 bench_min);
        if (ops_per_cycle < bench_min) tb_error("measure: below target");
        if (measure == "bench_uop") begin
          real uop_share = real'(bench_uop_blocks) / real'(bench_uop_blocks + bench_cache_blocks + 1e-9);
          $display("measure: blocks in the window from the micro-op cache %0d, from the cache path %0d (%.1f%% micro-op hits)",
                   bench_uop_blocks, bench_cache_blocks, 100.0 * uop_share);
          if (uop_share < 0.95) tb_error("measure: the window is not served by the micro-op cache");
        end
      end
    end
    if (measure == "latency") begin
      if (backend.latency_hits.count == 0) begin
        tb_error("measure: no redirect was measured");
      end else begin
        $display("measure: back-end redirect to first op: %s, target at most %0d", backend.latency_hits.summary(0),
                 latency_limit);
        if (backend.latency_uop_hits) $display("measure: the figure above counts micro-op hits alone");
        if (backend.latency_hits.worst > latency_limit) tb_error("measure: above target");
        latency.report(latency_limit);
      end
      if (backend.latency_uop_hits) report_latency_misses();
    end
    if (measure == "evict") evict.report();
    if (measure == "direction") begin
      real percent = lvf_branch_mispredict_percent();
      report_direction_classes();
      if (lvf_branches() == 0) begin
        tb_error("measure: no conditional branch after warm-up");
      end else begin
        if (mispredict_min > 0.0) begin
          $display("measure: direction mispredictions %.2f%% of %0d conditional branches after warm-up, expected at least %.1f%%",
                   percent, lvf_branches(), mispredict_min);
          if (percent < mispredict_min) tb_error("measure: below the expected rate");
        end else begin
          $display("measure: direction mispredictions %.2f%% of %0d conditional branches after warm-up, target under %.1f%%",
                   percent, lvf_branches(), mispredict_limit);
          if (percent >= mispredict_limit) tb_error("measure: at or above target");
        end
      end
    end
    if (measure == "returns") begin
      longint count, mispredicts;
      lvf_kind_stats(KIND_RETURN, count, mispredicts);
      if (count == 0) begin
        tb_error("measure: no return after warm-up");
      end else begin
        real percent = 100.0 * real'(mispredicts) / real'(count);
        $display("measure: return mispredictions %.2f%% (%0d of %0d returns after warm-up), target at most %.1f%%",
                 percent, mispredicts, count, return_limit);
        if (percent > return_limit) tb_error("measure: above target");
      end
    end
    if (measure == "ras_chain") report_chain();
    if (measure == "indirect" || measure == "indirect_long") begin
      longint count, mispredicts;
      lvf_kind_stats(KIND_INDIRECT, count, mispredicts);
      if (measure == "indirect") begin
        report_branch("switch jump", "switch_jump");
        report_branch("virtual call", "virtual_call");
      end else begin
        report_branch("long jump", "long_jump");
      end
      if (count == 0) begin
        tb_error("measure: no indirect jump after warm-up");
      end else begin
        real percent = 100.0 * real'(mispredicts) / real'(count);
        $display("measure: indirect target mispredictions %.2f%% (%0d of %0d jumps other than returns after warm-up), CTRL.ITTAGE %0d, limits %.1f%% to %.1f%%",
                 percent, mispredicts, count, ctrl_value[6], indirect_min, indirect_max);
        if (percent > indirect_max) tb_error("measure: above the limit");
        if (percent < indirect_min) tb_error("measure: below the limit");
      end
    end
    if (backend.full_live_at_redirect.size() != 0) begin
      string text = "";
      foreach (backend.full_live_at_redirect[i]) text = {text, $sformatf(" %0d", backend.full_live_at_redirect[i])};
      $display("tb: full-queue redirects with live entries:%s", text);
    end
  endtask

  // Report the scenario a directed test is written for
  task automatic report_reached();
    case (reach.kind)
      "full_second": begin
        $display("reached: first redirects at 63 live entries: %0d, second redirects at 64: %0d",
                 backend.full_first_at_63, backend.full_second_at_64);
        if (backend.full_second_at_64 == 0) tb_error("reach: no second redirect with 64 entries live");
      end
      "full_ifu": begin
        $display("reached: first redirects at 63 live entries: %0d, jal ops in the reserve entry at 64: %0d",
                 backend.full_first_at_63, backend.full_reserve_jals);
        if (backend.full_reserve_jals == 0) tb_error("reach: no jal in the reserve entry with 64 entries live");
      end
      "full_stall": begin
        $display("reached: redirects at 63 live entries after %0d held cycles, %s: %0d, second redirects at 64: %0d",
                 backend.full_queue_stall, "target then held in the 64th entry", backend.full_stalled_redirects,
                 backend.full_second_at_64);
        if (backend.full_stalled_redirects == 0)
          tb_error("reach: no redirect into a full queue with a stalled back end");
      end
      "loop_full": begin
        int live_min = 63;
        int live_max = 64;
        int fills = backend.full_fill_live.size();
        void'($value$plusargs("loop_live_min=%d", live_min));
        void'($value$plusargs("loop_live_max=%d", live_max));
        $display("reached: %0d fills with commit held, expected %0d to %0d entries live, every one at %s",
                 fills, live_min, live_max, backend.full_queue_loop);
        if (fills < 3) tb_error("reach: fewer than 3 fills with commit held");
        foreach (backend.full_fill_live[i]) begin
          if (backend.full_fill_live[i] < live_min || backend.full_fill_live[i] > live_max)
            tb_error($sformatf("reach: fill %0d ended with %0d entries live", i + 1, backend.full_fill_live[i]));
          if (backend.full_fill_loop[i] != backend.full_fill_live[i])
            tb_error($sformatf("reach: fill %0d has %0d of its %0d live entries at the loop", i + 1,
                               backend.full_fill_loop[i], backend.full_fill_live[i]));
        end
      end
      "ras_full": begin
        $display("reached: episodes with s1 held for a free return stack slot while commit was held: %0d (%0d in all, %0d cycles)",
                 ras.held_full_episodes, ras.full_episodes, ras.full_cycles);
        if (ras.held_full_episodes == 0) tb_error("reach: the speculative return stack never filled with commit held");
      end
      "ras_paths", "ras_return", "ras_fused": begin
        $display("reached: calls and returns delivered on wrong paths %0d, mispredicts at a call %0d (fused %0d), at a return %0d, flushes at a call %0d, at a return %0d",
                 backend.wrong_path_stack_ops, backend.mispredicts_at_call, backend.mispredicts_at_fused_call,
                 backend.mispredicts_at_return, backend.flushes_at_call, backend.flushes_at_return);
        if (reach.kind == "ras_fused" && backend.mispredicts_at_fused_call < 10)
          tb_error("reach: fewer than 10 mispredicts at a fused call");
        if (reach.kind == "ras_paths" && backend.wrong_path_stack_ops == 0)
          tb_error("reach: no call or return on a wrong path");
        if (reach.kind == "ras_paths" && backend.mispredicts_at_call == 0) tb_error("reach: no mispredict at a call");
        if (reach.kind == "ras_return" && backend.mispredicts_at_return == 0)
          tb_error("reach: no mispredict at a return");
      end
      default: reach.report();
    endcase
  endtask

  task automatic finish_test();
    ras.drain(200);
    train.drain(200);
    parity.finish();
    uop.finish();
    backend.report_again();
    lvf_report();
    ras.report();
    train.report();
    $display("tb: %0d cycles, %0d ops delivered, %0d dropped at redirects, %0d committed, %0d redirects (%0d replays)",
             cycle, backend.delivered_ops, backend.dropped_ops, backend.committed_ops, backend.redirects,
             backend.replays);
    $display("tb: %0d ops checked against the predicted end of their entry", backend.end_checked_ops);
    $display("tb: L2 %0d reads, %0d errors injected; walker %0d walks, %0d faults injected", l2.requests,
             l2.errors_injected, walker.requests, walker.faults_injected);
    counters.finish();
    prefetch.finish();
    report_figures();
    report_reached();
    if (errors == 0 && lvf_errors() == 0) $display("tb: PASS");
    else $display("tb: FAIL, %0d testbench errors, %0d model errors", errors, lvf_errors());
    if (lvf_errors() != 0) $error("tb: the reference model found %0d errors", lvf_errors());
    $finish;
  endtask

  // Random CTRL writes while the program runs
  initial begin
    wait (running);
    forever begin
      @(posedge clk);
      if (ctrl_toggle_permille != 0 && ($urandom % 1000) < ctrl_toggle_permille && rst_n) begin
        automatic int unsigned value = $urandom & 32'h3FF;
        if (!ctrl_toggle_fusion) value[CTRL_FUSION] = ctrl_value[CTRL_FUSION];
        write_ctrl(value);
      end
    end
  end

  initial begin
    if (!$value$plusargs("elf=%s", elf_path) || !$value$plusargs("trace=%s", trace_path)) begin
      $error("tb: +elf= and +trace= are required");
      $finish;
    end
    void'($value$plusargs("verbose=%d", verbosity));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("ctrl=%h", ctrl_value));
    void'($value$plusargs("ctrl_toggle_permille=%d", ctrl_toggle_permille));
    void'($value$plusargs("ctrl_toggle_fusion=%d", ctrl_toggle_fusion));
    void'($value$plusargs("reset_after_ops=%d", reset_after_ops));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("warmup_items=%d", warmup_items));
    void'($value$plusargs("measure=%s", measure));
    void'($value$plusargs("bench_min=%f", bench_min));
    void'($value$plusargs("latency_limit=%d", latency_limit));
    void'($value$plusargs("latency_miss_limit=%d", latency_miss_limit));
    void'($value$plusargs("latency_miss_min=%d", latency_miss_min));
    void'($value$plusargs("mispredict_limit=%f", mispredict_limit));
    void'($value$plusargs("mispredict_min=%f", mispredict_min));
    void'($value$plusargs("direction_labels=%s", direction_labels));
    void'($value$plusargs("return_limit=%f", return_limit));
    void'($value$plusargs("indirect_max=%f", indirect_max));
    void'($value$plusargs("indirect_min=%f", indirect_min));
    void'($value$plusargs("register_test=%d", register_test));

    if (lvf_init(elf_path, trace_path, verbosity) != 0) begin
      $error("tb: the reference model could not load the program");
      $finish;
    end
    lvf_set_ctrl(int'(ctrl_value));
    lvf_set_warmup(int'(warmup_items));
`ifdef LVF_TB_NO_RAS
    lvf_set_ras_check(0);
`endif
    boot_pc = 64'(lvf_item_pc(0));
    if (measure == "bench" || measure == "bench_uop") backend.bench_start_pc = lvf_symbol("bench_loop");
    reach.start();
    $display("tb: running %s from %h", elf_path, boot_pc);

    reset_block(pick(4, 16));
    if (register_test) check_registers();
    running = 1;

    // Run to the end of the program, resetting in mid-traffic where asked
    forever begin
      @(posedge clk);
      if (lvf_committed_items() >= progress_next) begin
        $display("tb: %0d of %0d trace items committed at cycle %0d", lvf_committed_items(), lvf_item_count(), cycle);
        progress_next = (lvf_committed_items() / PROGRESS_ITEMS + 1) * PROGRESS_ITEMS;
      end
      if (backend.done) begin
        repeat (4) @(posedge clk);
        finish_test();
      end
      if (errors != 0 || lvf_errors() != 0) begin
        repeat (20) @(posedge clk);
        finish_test();
      end
      if (cycle - backend.last_commit_cycle > watchdog && cycle - reset_release_cycle > watchdog) begin
        tb_error($sformatf("tb: watchdog: no op committed for %0d cycles; %0d of %0d trace items committed, next at %h",
                           watchdog, lvf_committed_items(), lvf_item_count(), lvf_item_pc(lvf_committed_items())));
        finish_test();
      end
      if (cycle > max_cycles) begin
        tb_error($sformatf("tb: program not finished after %0d cycles", max_cycles));
        finish_test();
      end
      if (resets != 0 && backend.committed_ops >= reset_after_ops) begin
        resets--;
        $display("tb: reset in mid-traffic at cycle %0d after %0d commits", cycle, backend.committed_ops);
        reset_after_ops = reset_after_ops + pick(200, 2000);
        reset_block(pick(1, 20));
        backend.last_commit_cycle = cycle;
        progress_next = PROGRESS_ITEMS;
      end
    end
  end

  // Note the first op after each reset
  always @(posedge clk) begin
    if (!rst_n) first_valid_cycle <= -1;
    else if (dlv_valid[0] && first_valid_cycle < 0) first_valid_cycle <= cycle;
  end

endmodule
