// Redirect fetches that the memory side refuses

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

  // Requests accepted and not yet answered, served or killed, by pointer
  bit     open[int];
  bit     previous_refused = 0;
  vaddr_t previous_vaddr;
  longint refusals = 0;

  // Partial kills, classified a cycle late against the IFU redirects of the
  // cycles before, of and after the kill
  bit     kill_seen = 0;
  int     kill_seen_ptr;
  int     kill_seen_kept;
  bit     redirect_seen[2] = '{0, 0};
  int     redirect_seen_ptr[2];
  longint ifu_kills = 0;
  longint ifu_kills_open = 0;
  longint ifu_open_max = 0;
  longint other_kills = 0;
  longint other_kills_open = 0;
  longint other_open_max = 0;

  initial void'($value$plusargs("hold_reach=%s", reach));

  // Return 1 when pointer a is younger than b
  function automatic bit younger(int a, int b);
    return a[6] == b[6] ? a[5:0] > b[5:0] : a[5:0] < b[5:0];
  endfunction

  // Count the open requests that a kill at ptr keeps
  function automatic int open_kept(int ptr);
    int count = 0;
    foreach (open[p]) if (!younger(p, ptr)) count++;
    return count;
  endfunction

  // Follow the memory side's open requests at the ports, and count those
  // that a partial kill keeps, split into IFU redirects and other kills
  always @(posedge clk) begin
    if (!rst_n) begin
      open.delete();
      kill_seen = 0;
      redirect_seen = '{0, 0};
    end else begin
      automatic bit redirect_now = wb_valid && wb_redirect;

      // Classify the last cycle's kill
      if (kill_seen) begin
        if (redirect_seen[0] && redirect_seen_ptr[0] == kill_seen_ptr ||
            redirect_seen[1] && redirect_seen_ptr[1] == kill_seen_ptr ||
            redirect_now && int'(wb_ptr) == kill_seen_ptr) begin
          ifu_kills++;
          if (kill_seen_kept != 0) ifu_kills_open++;
          if (kill_seen_kept > ifu_open_max) ifu_open_max = kill_seen_kept;
        end else begin
          other_kills++;
          if (kill_seen_kept != 0) other_kills_open++;
          if (kill_seen_kept > other_open_max) other_open_max = kill_seen_kept;
        end
      end
      kill_seen = kill_valid && !kill_all;
      kill_seen_ptr = int'(kill_ptr);
      kill_seen_kept = kill_seen ? open_kept(int'(kill_ptr)) : 0;
      redirect_seen[0] = redirect_seen[1];
      redirect_seen_ptr[0] = redirect_seen_ptr[1];
      redirect_seen[1] = redirect_now;
      redirect_seen_ptr[1] = int'(wb_ptr);

      // Apply the cycle's answers, served blocks, kills and new requests
      if (resp_valid && resp_ready) open.delete(int'(resp_ptr));
      if (uop_valid && uop_hit) open.delete(int'(uop_ptr));
      if (kill_all) begin
        open.delete();
      end else if (kill_valid) begin
        automatic int killed[$];
        foreach (open[p]) if (younger(p, int'(kill_ptr))) killed.push_back(p);
        foreach (killed[i]) open.delete(killed[i]);
      end
      if (req_valid && req_ready) open[int'(req_ptr)] = 1;
      if (req_valid && !req_ready) refusals++;
    end
  end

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

        // Take a target that the IFU sent and the memory side refused a cycle ahead
        if (previous_refused && previous_vaddr == target) begin
          held_ifu++;
          refused = 1;
          held_cycles++;
          hold_length = 1;
        end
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
      previous_refused = req_valid && !req_ready;
      previous_vaddr = req_vaddr;
    end
  end

  final begin
    $display("hold: %0d IFU redirects and %0d back-end flushes, %0d targets requested, refused by the memory side %0d and %0d times, %0d cycles in all, longest %0d",
             ifu_redirects, backend_flushes, served, held_ifu, held_backend, held_cycles, hold_max);
    $display("hold: targets requested after the redirect cycle %0d, at most %0d cycles after it", late, delay_max);
    $display("hold: %0d requests refused in all; open requests kept by IFU redirect kills in %0d of %0d, at most %0d; by other partial kills in %0d of %0d, at most %0d",
             refusals, ifu_kills_open, ifu_kills, ifu_open_max, other_kills_open, other_kills, other_open_max);
    if (reach == "ifu" && held_ifu == 0) $error("hold: no IFU redirect target was refused by the memory side");
    if (reach == "any" && held_ifu + held_backend == 0) $error("hold: no redirect target was refused by the memory side");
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
