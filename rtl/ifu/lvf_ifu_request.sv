// Fetch request buffer

module lvf_ifu_request
  import lvf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // FTQ request at ifu_ptr
    input  logic     ftq_valid,
    output logic     ftq_ready,
    input  ftq_ptr_t ftq_ptr,
    input  vaddr_t   ftq_vaddr,

    // Redirect fetches and kills of this cycle
    input logic     be_flush,
    input logic     be_fetch,
    input ftq_ptr_t be_ptr,
    input vaddr_t   be_vaddr,
    input logic     ifu_redirect,
    input ftq_ptr_t ifu_ptr,
    input vaddr_t   ifu_vaddr,
    input logic     override,
    input ftq_ptr_t override_ptr,

    // Micro-op lookup cannot take a request
    input logic hold,

    // Request to the memory side and the micro-op lookup
    output logic     req_valid,
    input  logic     req_ready,
    output ftq_ptr_t req_ptr,
    output vaddr_t   req_vaddr
);

  localparam int unsigned DEPTH = 2;

  logic     [DEPTH-1:0] valid_q;
  ftq_ptr_t [DEPTH-1:0] ptr_q;
  vaddr_t   [DEPTH-1:0] vaddr_q;

  // Kills of this cycle. A redirect removes every waiting request, as each is younger than the
  // redirected entry. An override of entry e removes no waiting request, because the FTQ offers
  // e + 1 at the earliest in the cycle of e's s3 result, the last that can override e, and a
  // stale offer is refused. The checker asserts this.
  logic                 redirect;
  logic                 ftq_stale;

  assign redirect  = be_flush || ifu_redirect;
  assign ftq_stale = override && ftq_younger(ftq_ptr, override_ptr);

  // Take an FTQ request while the last slot is free. The memory side's ready stays off this
  // port, so the FTQ's pointer update does not wait on the memory side's kill compares.
  logic ftq_take;

  assign ftq_ready = rst_n && !valid_q[DEPTH-1] && !redirect && !ftq_stale;
  assign ftq_take  = ftq_valid && ftq_ready;

  // Send a redirect's fetch first, then the oldest waiting request, then the FTQ's own. The
  // FTQ's request goes straight through only in a cycle without an override, so that the
  // override's pointer compare stays off the memory side's request. In an override cycle it
  // waits in the buffer.
  always_comb begin
    if (be_flush) begin
      req_valid = be_fetch;
      req_ptr   = be_ptr;
      req_vaddr = be_vaddr;
    end else if (ifu_redirect) begin
      req_valid = 1'b1;
      req_ptr   = ifu_ptr;
      req_vaddr = ifu_vaddr;
    end else if (valid_q[0]) begin
      req_valid = !hold;
      req_ptr   = ptr_q[0];
      req_vaddr = vaddr_q[0];
    end else begin
      req_valid = ftq_valid && !override && !hold;
      req_ptr   = ftq_ptr;
      req_vaddr = ftq_vaddr;
    end
    req_valid = req_valid && rst_n;
  end

  // Keep an FTQ request that did not go straight through
  logic head_sent;
  logic passed;
  logic push;

  assign head_sent = !redirect && valid_q[0] && req_valid && req_ready;
  assign passed    = !redirect && !valid_q[0] && req_valid && req_ready;
  assign push      = ftq_take && !passed;

  logic     [DEPTH-1:0] append;
  logic     [DEPTH-1:0] valid_d;
  ftq_ptr_t [DEPTH-1:0] ptr_d;
  vaddr_t   [DEPTH-1:0] vaddr_d;

  always_comb begin
    valid_d = valid_q;
    ptr_d   = ptr_q;
    vaddr_d = vaddr_q;

    // Move the waiting requests up behind a head that left
    if (head_sent) begin
      for (int i = 0; i < DEPTH - 1; i++) begin
        valid_d[i] = valid_q[i+1];
        ptr_d[i]   = ptr_q[i+1];
        vaddr_d[i] = vaddr_q[i+1];
      end
      valid_d[DEPTH-1] = 1'b0;
    end

    // Append behind the waiting requests, which stay contiguous from the head
    append = push ? ~valid_d & {valid_d[DEPTH-2:0], 1'b1} : '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (append[i]) begin
        valid_d[i] = 1'b1;
        ptr_d[i]   = ftq_ptr;
        vaddr_d[i] = ftq_vaddr;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || redirect) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk) begin
    ptr_q   <= ptr_d;
    vaddr_q <= vaddr_d;
  end

endmodule
