// AXI4 L2 model

module lvf_tb_axi
  import lvf_tb_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         axi_arvalid,
    output logic         axi_arready,
    input  logic [  1:0] axi_arid,
    input  logic [ 47:0] axi_araddr,
    input  logic [  7:0] axi_arlen,
    input  logic [  2:0] axi_arsize,
    input  logic [  1:0] axi_arburst,
    input  logic [  3:0] axi_arcache,
    input  logic [  2:0] axi_arprot,
    output logic         axi_rvalid,
    input  logic         axi_rready,
    output logic [  1:0] axi_rid,
    output logic [255:0] axi_rdata,
    output logic [  1:0] axi_rresp,
    output logic         axi_rlast
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef struct {
    bit          busy;
    bit          stale;
    logic [47:0] addr;
    longint      ready_at;
    int          beat;
    logic [1:0]  resp;
    logic [1:0][255:0] data;
  } read_t;

  // Knobs
  int unsigned latency_min = 4;
  int unsigned latency_max = 30;
  int unsigned arready_percent = 80;
  int unsigned error_permille = 0;
  bit          stale_after_reset = 0;
  bit          data_at_request = 0;

  read_t       reads[4];
  longint      now = 0;
  int          requests = 0;
  int          errors_injected = 0;
  int          beats = 0;
  bit          beat_held;

  initial begin
    void'($value$plusargs("axi_latency_min=%d", latency_min));
    void'($value$plusargs("axi_latency_max=%d", latency_max));
    void'($value$plusargs("axi_arready_pct=%d", arready_percent));
    void'($value$plusargs("axi_error_permille=%d", error_permille));
    void'($value$plusargs("axi_stale_after_reset=%d", stale_after_reset));
    void'($value$plusargs("axi_data_at_request=%d", data_at_request));
    foreach (reads[i]) reads[i].busy = 0;
    axi_arready = 0;
    axi_rvalid = 0;
    axi_rid = 0;
    axi_rdata = '0;
    axi_rresp = 0;
    axi_rlast = 0;
    beat_held = 0;
  end

  // Read one 32-byte beat from the memory image
  function automatic logic [255:0] beat_data(logic [47:0] addr);
    logic [255:0] data;
    for (int word = 0; word < 4; word++) data[64*word+:64] = lvf_mem_read64(longint'(addr) + 8 * word);
    return data;
  endfunction

  // Whether a read of a line from first to last is requested or in flight
  function automatic bit reading(longint first, longint last);
    if (axi_arvalid && longint'(axi_araddr) >= first && longint'(axi_araddr) <= last) return 1;
    foreach (reads[i])
      if (reads[i].busy && longint'(reads[i].addr) >= first && longint'(reads[i].addr) <= last) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    now++;
    if (!rst_n) begin
      // Keep reads in flight to answer after reset, or forget them
      foreach (reads[i]) begin
        if (reads[i].busy && stale_after_reset) reads[i].stale = 1;
        else reads[i].busy = 0;
        reads[i].ready_at = now + 2;
      end
      axi_arready <= 0;
      axi_rvalid <= 0;
      beat_held = 0;
    end else begin
      // Check and take a request
      if (axi_rvalid && axi_rready) begin
        beat_held = 0;
      end
      if (axi_arvalid && axi_arready) begin
        if (axi_arlen != 8'd1 || axi_arsize != 3'd5 || axi_arburst != 2'd1 || axi_arcache != 4'b1111)
          tb_error($sformatf("axi: request %0d len %0d size %0d burst %0d cache %b, expected 1, 5, 1, 1111",
                 axi_arid, axi_arlen, axi_arsize, axi_arburst, axi_arcache));
        if (!axi_arprot[2] || axi_arprot[1])
          tb_error($sformatf("axi: request prot %b, expected instruction and secure", axi_arprot));
        if (axi_araddr[5:0] != 0) tb_error($sformatf("axi: address %h is not line aligned", axi_araddr));
        if (reads[axi_arid].busy && !reads[axi_arid].stale)
          tb_error($sformatf("axi: second read on ID %0d while one is outstanding", axi_arid));
        reads[axi_arid].busy = 1;
        reads[axi_arid].stale = 0;
        reads[axi_arid].addr = axi_araddr;
        reads[axi_arid].ready_at = now + pick(latency_min, latency_max);
        reads[axi_arid].beat = 0;

        // Take the line now, so a store committed while the read is in
        // flight does not reach it, as from an L2 that ordered the read first
        if (data_at_request) begin
          reads[axi_arid].data[0] = beat_data(axi_araddr);
          reads[axi_arid].data[1] = beat_data(axi_araddr + 48'd32);
        end
        reads[axi_arid].resp = lvf_mem_ok(longint'(axi_araddr)) ? RESP_OKAY : RESP_DECERR;
        if (reads[axi_arid].resp == RESP_OKAY && error_permille != 0 && ($urandom % 1000) < error_permille) begin
          reads[axi_arid].resp = RESP_SLVERR;
          errors_injected++;
          lvf_note_axi_error(longint'(axi_araddr));
        end
        requests++;
      end

      // Send a beat, picking among ready IDs so that beats interleave
      if (!beat_held) begin
        automatic int candidates[$];
        for (int id = 0; id < 4; id++)
          if (reads[id].busy && reads[id].ready_at <= now) candidates.push_back(id);
        if (candidates.size() != 0) begin
          automatic int id = candidates[$urandom % candidates.size()];
          axi_rvalid <= 1;
          axi_rid <= 2'(id);
          axi_rdata <= data_at_request ? reads[id].data[reads[id].beat] :
                                         beat_data(reads[id].addr + 48'(32 * reads[id].beat));
          axi_rresp <= reads[id].resp;
          axi_rlast <= reads[id].beat == 1;
          beats++;
          beat_held = 1;
          if (reads[id].beat == 1) reads[id].busy = 0;
          else begin
            reads[id].beat = 1;
            reads[id].ready_at = now + pick(0, 3);
          end
        end else begin
          axi_rvalid <= 0;
        end
      end
      axi_arready <= chance(arready_percent);
    end
  end

endmodule
