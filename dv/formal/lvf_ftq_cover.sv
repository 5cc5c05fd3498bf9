// FTQ proof covers

module lvf_ftq_cover
  import lvf_pkg::*;
#(
    parameter int unsigned ENTRIES = 8
) (
    input logic     clk,
    input logic     rst_n,
    input ftq_ptr_t bpu_ptr,
    input ftq_ptr_t ifu_ptr,
    input ftq_ptr_t commit_ptr,
    input logic     early_send_consume,
    input logic     wb_accept,
    input logic     ifu_redirect_fire,
    input logic     be_fire,
    input logic     redirect_fire,
    input logic     override_fire,
    input ftq_ptr_t override_ptr,
    input logic     consume
);

  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned POS_W = IDX_W + 1;

  typedef logic [POS_W-1:0] pos_t;

  function automatic pos_t pos(ftq_ptr_t ptr);
    return {ptr.wrap, ptr.idx[IDX_W-1:0]};
  endfunction

  pos_t bpu_age;
  pos_t ifu_age;
  pos_t override_age;

  assign bpu_age      = pos(bpu_ptr) - pos(commit_ptr);
  assign ifu_age      = pos(ifu_ptr) - pos(commit_ptr);
  assign override_age = pos(override_ptr) - pos(commit_ptr);

  // Count consumes, to show a full turn of the queue
  logic [POS_W:0] consumed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      consumed <= '0;
    end else if (consume && consumed != '1) begin
      consumed <= consumed + 1'b1;
    end
  end

  // States each proof must be able to reach
  reach_full :
  cover property (@(posedge clk) rst_n && bpu_age == pos_t'(ENTRIES));
  reach_full_wrapped :
  cover property (@(posedge clk) rst_n && bpu_age == pos_t'(ENTRIES) && commit_ptr.wrap);
  reach_redirect_full :
  cover property (@(posedge clk) rst_n && redirect_fire && bpu_age == pos_t'(ENTRIES));
  reach_reserve_taken :
  cover property (@(posedge clk) rst_n && early_send_consume && bpu_age == pos_t'(ENTRIES - 1));
  reach_override_pullback :
  cover property (@(posedge clk) rst_n && override_fire && ifu_age > override_age + pos_t'(1));
  reach_backend_consume :
  cover property (@(posedge clk) rst_n && be_fire && consume);
  reach_ifu_redirect_consume :
  cover property (@(posedge clk) rst_n && ifu_redirect_fire && consume);
  reach_writeback_full :
  cover property (@(posedge clk) rst_n && wb_accept && bpu_age == pos_t'(ENTRIES));
  reach_commit_turn :
  cover property (@(posedge clk) rst_n && consumed == (POS_W + 1)'(ENTRIES + 1));

endmodule
