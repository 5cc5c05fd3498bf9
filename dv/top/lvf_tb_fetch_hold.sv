// Redirect fetches that the memory side refuses

module lvf_tb_fetch_hold
  import lvf_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         wb_valid,
    input logic         wb_redirect,
    input vaddr_t       wb_target,
    input fetch_flush_t flush,
    input logic         req_valid,
    input logic         req_ready,
    input vaddr_t       req_vaddr
);

  // The last redirect whose target has not been requested yet
  bit     pending = 0;
  bit     pending_backend = 0;
  bit     refused = 0;
  vaddr_t target;

  longint ifu_redirects = 0;
  longint backend_flushes = 0;
  longint served = 0;
  longint held_ifu = 0;
  longint held_backend = 0;
  longint held_cycles = 0;
  longint hold_max = 0;
  longint hold_length = 0;
  longint delay = 0;
  longint late = 0;
  longint delay_max = 0;
  string  reach = "";

  initial void'($value$plusargs("hold_reach=%s", reach));

  always @(posedge clk) begin
    if (!rst_n) begin
      pending = 0;
    end else begin
      // Take the cycle's redirect, a back-end flush first
      if (flush.valid && flush.backend) begin
        pending = flush.refetch && !flush.target_fault;
        pending_backend = 1;
        refused = 0;
        hold_length = 0;
        target = flush.target;
        backend_flushes++;
      end else if (wb_valid && wb_redirect) begin
        pending = 1;
        pending_backend = 0;
        refused = 0;
        hold_length = 0;
        target = wb_target;
        ifu_redirects++;
      end

      // Follow the target's request until the memory side takes it
      if (pending && (flush.valid && flush.backend || wb_valid && wb_redirect)) delay = 0;
      else if (pending) delay++;
      if (pending && req_valid && req_vaddr == target) begin
        if (req_ready) begin
          pending = 0;
          served++;
          if (delay > 0) late++;
          if (delay > delay_max) delay_max = delay;
          if (hold_length > hold_max) hold_max = hold_length;
        end else begin
          if (!refused) begin
            if (pending_backend) held_backend++;
            else held_ifu++;
          end
          refused = 1;
          held_cycles++;
          hold_length++;
        end
      end
    end
  end

  final begin
    $display("hold: %0d IFU redirects and %0d back-end flushes, %0d targets requested, refused by the memory side %0d and %0d times, %0d cycles in all, longest %0d",
             ifu_redirects, backend_flushes, served, held_ifu, held_backend, held_cycles, hold_max);
    $display("hold: targets requested after the redirect cycle %0d, at most %0d cycles after it", late, delay_max);
    if (reach == "ifu" && held_ifu == 0) $error("hold: no IFU redirect target was refused by the memory side");
    if (reach == "any" && held_ifu + held_backend == 0) $error("hold: no redirect target was refused by the memory side");
  end

endmodule

bind lvf_ifu lvf_tb_fetch_hold u_tb_fetch_hold (
    .clk        (clk),
    .rst_n      (rst_n),
    .wb_valid   (ftq.wb_valid),
    .wb_redirect(ftq.wb_redirect),
    .wb_target  (ftq.wb_target),
    .flush      (ftq.flush),
    .req_valid  (mem.req_valid),
    .req_ready  (mem.req_ready),
    .req_vaddr  (mem.req_vaddr)
);
