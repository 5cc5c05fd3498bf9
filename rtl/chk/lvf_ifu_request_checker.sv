// Fetch request buffer checker

module lvf_ifu_request_checker
  import lvf_pkg::*;
#(
    parameter int unsigned DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    input logic     ftq_ready,
    input logic     redirect,
    input logic     override,
    input ftq_ptr_t override_ptr,
    input logic     hold,

    input logic     req_valid,
    input logic     req_ready,
    input ftq_ptr_t req_ptr,
    input vaddr_t   req_vaddr,

    input logic     [DEPTH-1:0] valid_q,
    input ftq_ptr_t [DEPTH-1:0] ptr_q,
    // Only the head's address is compared
    /* verilator lint_off UNUSEDSIGNAL */
    input vaddr_t   [DEPTH-1:0] vaddr_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Waiting requests stay contiguous from the head and in FTQ order
  a_request_contiguous :
  assert property (@(posedge clk) rst_n && valid_q[1] |-> valid_q[0]);

  a_request_order :
  assert property (@(posedge clk) rst_n && valid_q[1] |-> ptr_q[1] == ftq_ptr_inc(ptr_q[0]));

  // A full buffer refuses the FTQ
  a_request_full :
  assert property (@(posedge clk) rst_n && valid_q[DEPTH-1] |-> !ftq_ready);

  // The oldest waiting request goes first
  a_request_head_first :
  assert property (@(posedge clk)
    rst_n && !redirect && valid_q[0] && req_valid |-> req_ptr == ptr_q[0] && req_vaddr == vaddr_q[0]);

  // Only a redirect fetch passes a held lookup
  a_request_hold :
  assert property (@(posedge clk) rst_n && hold && !redirect |-> !req_valid);

  // A head that neither leaves nor is killed stays as it was
  a_request_head_kept :
  assert property (@(posedge clk)
    rst_n && valid_q[0] && !(req_valid && req_ready) && !redirect &&
      !(override && ftq_younger(
      ptr_q[0], override_ptr
  )) |=> valid_q[0] && ptr_q[0] == $past(
      ptr_q[0]
  ) && vaddr_q[0] == $past(
      vaddr_q[0]
  ));

endmodule
