// Fetch request buffer checker

module lvf_ifu_request_checker
  import lvf_pkg::*;
#(
    parameter int unsigned DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    input logic     ftq_valid,
    input logic     ftq_ready,
    input ftq_ptr_t ftq_ptr,
    input vaddr_t   ftq_vaddr,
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

  // An override never names an entry older than a waiting request, so the buffer keeps no kill
  // of its own for it, and a request that an override kills is never sent
  for (genvar i = 0; i < DEPTH; i++) begin : g_override
    a_request_override_older :
    assert property (@(posedge clk) rst_n && override && !redirect && valid_q[i] |-> !ftq_younger(
        ptr_q[i], override_ptr
    ));
  end

  a_request_not_stale :
  assert property (@(posedge clk) rst_n && override && !redirect && req_valid |-> !ftq_younger(
      req_ptr, override_ptr
  ));

  // The oldest waiting request goes first, and is offered whenever the lookup can take it
  a_request_head_first :
  assert property (@(posedge clk)
    rst_n && !redirect && valid_q[0] && req_valid |-> req_ptr == ptr_q[0] && req_vaddr == vaddr_q[0]);

  a_request_progress :
  assert property (@(posedge clk) rst_n && !redirect && valid_q[0] && !hold |-> req_valid);

  // Only a redirect fetch passes a held lookup
  a_request_hold :
  assert property (@(posedge clk) rst_n && hold && !redirect |-> !req_valid);

  // A head that does not leave stays as it was
  a_request_head_kept :
  assert property (@(posedge clk)
    rst_n && valid_q[0] && !(req_valid && req_ready) && !redirect |=>
      valid_q[0] && ptr_q[0] == $past(
      ptr_q[0]
  ) && vaddr_q[0] == $past(
      vaddr_q[0]
  ));

  // Track the requests taken from the FTQ and not yet sent, apart from the buffer, and check
  // that each is sent once, in order and with its address
  localparam int unsigned TRACKED = DEPTH + 1;

  logic                      taken;
  logic                      sent;
  int unsigned               tracked_count;
  ftq_ptr_t    [TRACKED-1:0] tracked_ptr;
  vaddr_t      [TRACKED-1:0] tracked_vaddr;
  ftq_ptr_t                  expected_ptr;
  vaddr_t                    expected_vaddr;

  assign taken = ftq_valid && ftq_ready;
  assign sent = !redirect && req_valid && req_ready;
  assign expected_ptr = (tracked_count != 0) ? tracked_ptr[0] : ftq_ptr;
  assign expected_vaddr = (tracked_count != 0) ? tracked_vaddr[0] : ftq_vaddr;

  always_ff @(posedge clk) begin
    if (!rst_n || redirect) begin
      tracked_count <= 0;
    end else begin
      int unsigned count;
      count = tracked_count;
      if (sent && count != 0) begin
        for (int i = 0; i < TRACKED - 1; i++) begin
          tracked_ptr[i]   <= tracked_ptr[i+1];
          tracked_vaddr[i] <= tracked_vaddr[i+1];
        end
        count = count - 1;
      end
      if (taken && !(sent && tracked_count == 0) && count < TRACKED) begin
        tracked_ptr[count]   <= ftq_ptr;
        tracked_vaddr[count] <= ftq_vaddr;
        count = count + 1;
      end
      tracked_count <= count;
    end
  end

  a_request_once :
  assert property (@(posedge clk)
    rst_n && sent |-> (tracked_count != 0 || taken) && req_ptr == expected_ptr &&
      req_vaddr == expected_vaddr);

  a_request_tracked :
  assert property (@(posedge clk) rst_n |-> tracked_count <= DEPTH);

endmodule
