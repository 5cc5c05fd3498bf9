// Redirect target fetches at the memory side

module lvf_tb_fetch_hold
  import lvf_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         wb_valid,
    input logic         wb_redirect,
    input logic   [6:0] wb_ptr,
    input vaddr_t       wb_target,
    input fetch_flush_t flush,
    input logic         req_valid,
    input logic         req_ready,
    input logic   [6:0] req_ptr,
    input vaddr_t       req_vaddr,
    input logic         resp_valid,
    input logic         resp_ready,
    input logic   [6:0] resp_ptr,
    input logic         kill_valid,
    input logic         kill_all,
    input logic   [6:0] kill_ptr,
    input logic         uop_valid,
    input logic         uop_hit,
    input logic   [6:0] uop_ptr
);

  // Count a target answered this late as one that waited for a line fill. A hit is answered
  // two cycles after its request.
  localparam longint FillLatency = 8;

  // Minimum counts, all required
  longint ifu_min = -1;
  longint backend_min = -1;
  longint cross_min = -1;
  longint fill_min = -1;

  longint cycle = 0;
  longint ifu_taken = 0;
  longint backend_taken = 0;
  longint faulting = 0;
  longint refused = 0;
  longint crossing = 0;
  longint filled = 0;
  longint served = 0;
  longint other_refusals = 0;

  // Accept cycle of each redirect target request not yet answered, served or killed
  longint target_open[int];

  initial begin
    void'($value$plusargs("hold_ifu_min=%d", ifu_min));
    void'($value$plusargs("hold_backend_min=%d", backend_min));
    void'($value$plusargs("hold_cross_min=%d", cross_min));
    void'($value$plusargs("hold_fill_min=%d", fill_min));
  end

  // Return 1 when pointer a is younger than b
  function automatic bit younger(int a, int b);
    return a[6] == b[6] ? a[5:0] > b[5:0] : a[5:0] < b[5:0];
  endfunction

  // Check that the target request of the cycle's redirect is taken in that cycle
  function automatic bit target_taken(int ptr, vaddr_t target);
    return req_valid && req_ready && int'(req_ptr) == ptr && req_vaddr == target;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      target_open.delete();
    end else begin
      automatic bit     be_flush = flush.valid && flush.backend;
      automatic bit     redirect = !be_flush && wb_valid && wb_redirect;
      automatic bit     expect_target = 0;
      automatic int     target_ptr;
      automatic vaddr_t target;

      cycle++;

      // Follow the open target requests through answers, served blocks and kills
      if (resp_valid && resp_ready && target_open.exists(int'(resp_ptr))) begin
        if (cycle - target_open[int'(resp_ptr)] >= FillLatency) filled++;
        target_open.delete(int'(resp_ptr));
      end
      if (uop_valid && uop_hit && target_open.exists(int'(uop_ptr))) begin
        served++;
        target_open.delete(int'(uop_ptr));
      end
      if (kill_all) begin
        target_open.delete();
      end else if (kill_valid) begin
        automatic int killed[$];
        foreach (target_open[p]) if (younger(p, int'(kill_ptr))) killed.push_back(p);
        foreach (killed[i]) target_open.delete(killed[i]);
      end

      // Find the cycle's redirect target, a back-end flush first
      if (be_flush && flush.refetch && flush.target_fault) begin
        faulting++;
      end else if (be_flush && flush.refetch) begin
        expect_target = 1;
        target_ptr = (int'(flush.ptr) + 1) % 128;
        target = flush.target;
      end else if (redirect) begin
        expect_target = 1;
        target_ptr = (int'(wb_ptr) + 1) % 128;
        target = wb_target;
      end

      if (expect_target && !target_taken(target_ptr, target)) begin
        refused++;
        $error("hold: the %s target %h of entry %0d was not taken in its cycle (valid %0b, ready %0b)",
               be_flush ? "back-end flush" : "IFU redirect", target, target_ptr, req_valid,
               req_ready);
      end else if (expect_target) begin
        if (be_flush) backend_taken++;
        else ifu_taken++;
        if (req_vaddr[5]) crossing++;
        target_open[target_ptr] = cycle;
        if (redirect && ifu_taken % 512 == 0) begin
          $display("hold: %0d IFU redirect and %0d back-end flush targets taken at cycle %0d",
                   ifu_taken, backend_taken, cycle);
        end
      end else if (req_valid && !req_ready) begin
        other_refusals++;
      end
    end
  end

  final begin
    $display("hold: %0d IFU redirect and %0d back-end flush targets taken in their cycle, %0d refused, %0d faulting targets",
             ifu_taken, backend_taken, refused, faulting);
    $display("hold: of the targets, %0d crossed a line, %0d were answered %0d or more cycles late, as after a fill, and %0d were served by the micro-op cache; %0d other requests were refused",
             crossing, filled, FillLatency, served, other_refusals);
    if (ifu_min < 0 || backend_min < 0 || cross_min < 0 || fill_min < 0) begin
      $error("hold: a +hold_*_min plusarg is missing");
    end
    if (ifu_taken < ifu_min) $error("hold: %0d IFU redirect targets taken, fewer than %0d", ifu_taken, ifu_min);
    if (backend_taken < backend_min) begin
      $error("hold: %0d back-end flush targets taken, fewer than %0d", backend_taken, backend_min);
    end
    if (crossing < cross_min) $error("hold: %0d targets crossed a line, fewer than %0d", crossing, cross_min);
    if (filled < fill_min) $error("hold: %0d targets answered late, fewer than %0d", filled, fill_min);
    if (other_refusals == 0) $error("hold: the memory side refused no request");
  end

endmodule

bind lvf_ifu lvf_tb_fetch_hold u_tb_fetch_hold (
    .clk        (clk),
    .rst_n      (rst_n),
    .wb_valid   (ftq.wb_valid),
    .wb_redirect(ftq.wb_redirect),
    .wb_ptr     (ftq.wb_ptr),
    .wb_target  (ftq.wb_target),
    .flush      (ftq.flush),
    .req_valid  (mem.req_valid),
    .req_ready  (mem.req_ready),
    .req_ptr    (mem.req_ptr),
    .req_vaddr  (mem.req_vaddr),
    .resp_valid (mem.resp_valid),
    .resp_ready (mem.resp_ready),
    .resp_ptr   (mem.resp_ptr),
    .kill_valid (mem.kill_valid),
    .kill_all   (mem.kill_all),
    .kill_ptr   (mem.kill_ptr),
    .uop_valid  (mem.uop_valid),
    .uop_hit    (mem.uop_hit),
    .uop_ptr    (mem.uop_ptr)
);
