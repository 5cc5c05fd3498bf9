// AXI4 read L2 model

module lvf_mem_l2_model
  import lvf_pkg::*;
  import lvf_mem_tb_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  axi_arvalid,
    output logic                  axi_arready,
    input  logic [AXI_ID_W-1:0]   axi_arid,
    input  logic [AXI_ADDR_W-1:0] axi_araddr,
    input  logic [7:0]            axi_arlen,
    input  logic [2:0]            axi_arsize,
    input  logic [1:0]            axi_arburst,
    input  logic [3:0]            axi_arcache,
    input  logic [2:0]            axi_arprot,
    output logic                  axi_rvalid,
    input  logic                  axi_rready,
    output logic [AXI_ID_W-1:0]   axi_rid,
    output logic [AXI_DATA_W-1:0] axi_rdata,
    output logic [1:0]            axi_rresp,
    output logic                  axi_rlast
);

  localparam int unsigned IDS = 1 << AXI_ID_W;

  typedef struct {
    logic            busy;
    logic            stale;
    paddr_t          addr;
    line_data_t      data;
    logic [1:0]      resp [2];
    int unsigned     beat;
    longint unsigned due;
  } read_t;

  read_t reads[IDS];

  logic                  held_valid;
  logic [AXI_ID_W-1:0]   held_id;
  logic                  ar_pending;
  logic [AXI_ID_W-1:0]   ar_id;
  logic [AXI_ADDR_W-1:0] ar_addr;
  logic [2:0]            ar_prot;
  logic                  rst_seen;

  initial begin
    for (int id = 0; id < IDS; id++) reads[id].busy = 1'b0;
    axi_arready = 1'b0;
    axi_rvalid  = 1'b0;
    axi_rid     = '0;
    axi_rdata   = '0;
    axi_rresp   = '0;
    axi_rlast   = 1'b0;
    held_valid  = 1'b0;
    held_id     = '0;
    ar_pending  = 1'b0;
    ar_id       = '0;
    ar_addr     = '0;
    ar_prot     = '0;
    rst_seen    = 1'b0;
  end

  task automatic start_beat(input logic [AXI_ID_W-1:0] id);
    axi_rvalid <= 1'b1;
    axi_rid    <= id;
    axi_rdata  <= reads[id].data[reads[id].beat*AXI_DATA_W+:AXI_DATA_W];
    axi_rresp  <= reads[id].resp[reads[id].beat];
    axi_rlast  <= reads[id].beat == 1;
    held_valid <= 1'b1;
    held_id    <= id;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      // Reset the model, or keep reads to return after reset as stale beats
      for (int id = 0; id < IDS; id++) begin
        if (env != null && env.stale_after_reset && reads[id].busy) begin
          reads[id].stale = 1'b1;
          reads[id].due   = env.cycle + 2 + env.rng.below(6);
        end else begin
          reads[id].busy = 1'b0;
        end
      end
      if (axi_arvalid) env.fail("L2: ARVALID high in reset");
      if (axi_rready) env.fail("L2: RREADY high in reset");
      axi_arready <= 1'b0;
      axi_rvalid  <= 1'b0;
      held_valid  <= 1'b0;
      ar_pending  <= 1'b0;
      rst_seen    <= 1'b0;
    end else begin
      rst_seen <= 1'b1;

      // Check the address channel
      if (ar_pending && !(axi_arvalid && axi_arid == ar_id && axi_araddr == ar_addr
                          && axi_arprot == ar_prot)) begin
        env.fail($sformatf("L2: AR withdrawn or changed before ARREADY (id %0d addr %h)", ar_id, ar_addr));
      end
      if (rst_seen && !axi_rready) env.fail("L2: RREADY low out of reset");

      if (axi_arvalid) begin
        if (axi_arlen != 8'd1 || axi_arsize != 3'd5 || axi_arburst != 2'd1 || axi_arcache != 4'hF)
          env.fail($sformatf("L2: AR len %0d size %0d burst %0d cache %h", axi_arlen, axi_arsize,
                             axi_arburst, axi_arcache));
        if (axi_araddr[5:0] != 6'd0) env.fail($sformatf("L2: AR address %h not line aligned", axi_araddr));
        if (axi_arprot[2] != 1'b1 || axi_arprot[1] != 1'b0)
          env.fail($sformatf("L2: ARPROT %b", axi_arprot));
      end

      // Accept an address
      if (axi_arvalid && axi_arready) begin
        ar_record_t record;
        if (reads[axi_arid].busy && !reads[axi_arid].stale)
          env.fail($sformatf("L2: second read on ID %0d while one is outstanding", axi_arid));
        if (reads[axi_arid].stale && held_valid && held_id == axi_arid) begin
          env.fail($sformatf("L2: new read on ID %0d before its stale beat was taken", axi_arid));
        end
        reads[axi_arid].busy  = 1'b1;
        reads[axi_arid].stale = 1'b0;
        reads[axi_arid].addr  = axi_araddr & ~paddr_t'(LINE_BYTES - 1);
        reads[axi_arid].data  = env.world.line_data(reads[axi_arid].addr);
        reads[axi_arid].resp[0] = 2'b00;
        reads[axi_arid].resp[1] = 2'b00;
        if (env.world.line_has_error(reads[axi_arid].addr)) begin
          reads[axi_arid].resp[env.world.line_error_beat[reads[axi_arid].addr]] =
              env.world.line_resp[reads[axi_arid].addr];
        end
        reads[axi_arid].beat = 0;
        reads[axi_arid].due  = env.cycle + env.rng.range(env.read_latency_min, env.read_latency_max);
        record.cycle = env.cycle;
        record.id    = axi_arid;
        record.addr  = reads[axi_arid].addr;
        record.prot  = axi_arprot;
        env.ar_log.push_back(record);
      end
      ar_pending <= axi_arvalid && !axi_arready;
      ar_id      <= axi_arid;
      ar_addr    <= axi_araddr;
      ar_prot    <= axi_arprot;
      axi_arready <= env.rng.chance(env.arready_percent);

      // Retire the beat taken this cycle
      if (held_valid && axi_rready) begin
        int busy_reads;
        busy_reads = 0;
        for (int id = 0; id < IDS; id++) if (reads[id].busy && !reads[id].stale) busy_reads++;
        if (busy_reads > env.max_reads_outstanding) env.max_reads_outstanding = busy_reads;
        if (reads[held_id].stale) env.stale_beats++;
        if (reads[held_id].resp[reads[held_id].beat] != 2'b00) env.error_beats++;
        if (reads[held_id].beat == 0) begin
          for (int id = 0; id < IDS; id++) if (id != held_id && reads[id].busy && reads[id].beat == 1) env.interleaved_beats++;
        end
        if (reads[held_id].beat == 1) reads[held_id].busy = 1'b0;
        else begin
          reads[held_id].beat = 1;
          reads[held_id].due  = env.cycle + (env.rng.chance(env.beat_gap_percent) ? env.rng.range(1, 6) : 1);
        end
      end

      env.reads_busy = 0;
      for (int id = 0; id < IDS; id++) if (reads[id].busy && !reads[id].stale) env.reads_busy++;

      // Pick the next beat, interleaving IDs at random
      if (!(held_valid && !axi_rready)) begin
        int candidates[$];
        candidates.delete();
        for (int id = 0; id < IDS; id++) begin
          if (reads[id].busy && reads[id].due <= env.cycle + 1) candidates.push_back(id);
        end
        if (candidates.size() > 0 && env.rng.chance(85)) begin
          start_beat(AXI_ID_W'(candidates[env.rng.below(candidates.size())]));
        end else begin
          axi_rvalid <= 1'b0;
          held_valid <= 1'b0;
        end
      end
    end
  end

endmodule
