// MSHR proof harness

module lvf_mshr_formal
  import lvf_pkg::*;
  import lvf_mem_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             fence_i,
    input logic [LINES-1:0] dm_valid,
    input logic [LINES-1:0] dm_pending,
    input logic [LINES-1:0] dm_ppn,
    input logic [      1:0] dm_set,
    input logic             pf_valid,
    input logic             pf_ppn,
    input logic [      2:0] pf_set,
    input logic             axi_arready,
    input logic             axi_rvalid,
    input logic [      1:0] axi_rid,
    input logic [      1:0] axi_rresp,
    input logic             axi_rlast
);

  // Draw the lines from a few tags and sets, with line 1 in the set after
  // line 0 as in a window
  mshr_key_t [LINES-1:0] dm_key;
  mshr_key_t             pf_key;

  always_comb begin
    dm_key[0] = '{ppn: ppn_t'(dm_ppn[0]), set: set_t'(dm_set)};
    dm_key[1] = '{ppn: ppn_t'(dm_ppn[1]), set: set_t'(dm_set) + set_t'(1)};
    pf_key    = '{ppn: ppn_t'(pf_ppn), set: set_t'(pf_set)};
  end

  logic       ar_req_valid;
  mshr_id_t   ar_req_id;
  line_addr_t ar_req_line;
  logic       ar_req_user;
  logic       ar_req_take;
  logic       ar_done;
  mshr_id_t   ar_done_id;
  logic       beat_valid;
  mshr_id_t   beat_id;
  logic       beat_error;

  /* verilator lint_off PINCONNECTEMPTY */
  lvf_icache_mshr u_mshr (
      .clk         (clk),
      .rst_n       (rst_n),
      .fence_i     (fence_i),
      .dm_valid    (dm_valid),
      .dm_pending  (dm_pending),
      .dm_key      (dm_key),
      .dm_user     (1'b0),
      .dm_grant    (),
      .pf_valid    (pf_valid),
      .pf_key      (pf_key),
      .pf_user     (1'b0),
      .pf_present  (),
      .pf_alloc    (),
      .ar_req_valid(ar_req_valid),
      .ar_req_id   (ar_req_id),
      .ar_req_line (ar_req_line),
      .ar_req_user (ar_req_user),
      .ar_req_take (ar_req_take),
      .ar_done     (ar_done),
      .ar_done_id  (ar_done_id),
      .beat_valid  (beat_valid),
      .beat_id     (beat_id),
      .beat_data   ('0),
      .beat_error  (beat_error),
      .line_valid  (),
      .line_key    (),
      .line_data   (),
      .fill_valid  (),
      .fill_id     (),
      .fill_key    (),
      .done        (),
      .done_error  ()
  );

  lvf_axi_read u_axi (
      .clk         (clk),
      .rst_n       (rst_n),
      .ar_req_valid(ar_req_valid),
      .ar_req_id   (ar_req_id),
      .ar_req_line (ar_req_line),
      .ar_req_user (ar_req_user),
      .ar_req_take (ar_req_take),
      .ar_done     (ar_done),
      .ar_done_id  (ar_done_id),
      .beat_valid  (beat_valid),
      .beat_id     (beat_id),
      .beat_data   (),
      .beat_error  (beat_error),
      .axi_arvalid (),
      .axi_arready (axi_arready),
      .axi_arid    (),
      .axi_araddr  (),
      .axi_arlen   (),
      .axi_arsize  (),
      .axi_arburst (),
      .axi_arcache (),
      .axi_arprot  (),
      .axi_rvalid  (axi_rvalid),
      .axi_rready  (),
      .axi_rid     (axi_rid),
      .axi_rdata   ('0),
      .axi_rresp   (axi_rresp),
      .axi_rlast   (axi_rlast)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Start every trace in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

endmodule
