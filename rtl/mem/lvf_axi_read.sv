// AXI4 read master for line fills

module lvf_axi_read
  import lvf_pkg::*;
  import lvf_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Next read from the MSHRs
    input  logic       ar_req_valid,
    input  mshr_id_t   ar_req_id,
    input  line_addr_t ar_req_line,
    input  logic       ar_req_user,
    output logic       ar_req_take,
    output logic       ar_done,
    output mshr_id_t   ar_done_id,

    // Beats to the MSHRs
    output logic                      beat_valid,
    output mshr_id_t                  beat_id,
    output logic     [AXI_DATA_W-1:0] beat_data,
    output logic                      beat_error,

    // AXI4 read channels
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
    input  logic         axi_rlast
);

  localparam int unsigned RESP_ERROR_BIT = 1;
  localparam int unsigned PROT_PRIVILEGED = 0;
  localparam int unsigned PROT_INSTRUCTION = 2;

  logic       ar_valid_q;
  mshr_id_t   ar_id_q;
  line_addr_t ar_line_q;
  logic       ar_user_q;

  // Load the AR register when it is empty or its read is accepted
  assign ar_done = ar_valid_q && axi_arready;
  assign ar_done_id = ar_id_q;
  assign ar_req_take = ar_req_valid && (!ar_valid_q || axi_arready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (!ar_valid_q || axi_arready) begin
      ar_valid_q <= ar_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_req_take) begin
      ar_id_q   <= ar_req_id;
      ar_line_q <= ar_req_line;
      ar_user_q <= ar_req_user;
    end
  end

  assign axi_arvalid = ar_valid_q && rst_n;
  assign axi_arid = ar_id_q;
  assign axi_araddr = {ar_line_q, LINE_OFFSET_W'(0)};
  assign axi_arlen = AXI_LEN_LINE;
  assign axi_arsize = AXI_SIZE_32B;
  assign axi_arburst = AXI_BURST_INCR;
  assign axi_arcache = AXI_CACHE_WB_ALLOC;

  always_comb begin
    axi_arprot = '0;
    axi_arprot[PROT_INSTRUCTION] = 1'b1;
    axi_arprot[PROT_PRIVILEGED] = !ar_user_q;
  end

  // Accept every beat
  assign axi_rready = rst_n;
  assign beat_valid = axi_rvalid && axi_rready;
  assign beat_id = axi_rid;
  assign beat_data = axi_rdata;
  assign beat_error = axi_rresp[RESP_ERROR_BIT];

  // Beats are counted per ID, so RLAST is only checked by the assertions
  logic unused_rlast;
  assign unused_rlast = axi_rlast;

endmodule
