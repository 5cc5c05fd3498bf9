// Committed return stack against the call stack of the trace

`define LVF_TB_RAS tb.dut.u_bpu.u_core.u_ras

module lvf_tb_ras
  import lvf_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  localparam int Entries = 32;
  localparam int AddressBits = 50;
  localparam int ErrorsShown = 10;

  // Results
  longint events = 0;
  longint pushes = 0;
  longint pops = 0;
  longint swaps = 0;
  longint entries_compared = 0;
  int     deepest_count = 0;
  int     mismatches = 0;
  longint full_cycles = 0;
  int     full_episodes = 0;
  int     held_full_episodes = 0;
  bit     present = 1;

  // Event whose registers are compared in the next cycle
  longint next_event = 0;
  int     count = 0;
  bit     compare_pending = 0;
  longint compare_event;
  bit     full_before = 0;

  function automatic void mismatch(string text);
    mismatches++;
    if (mismatches <= ErrorsShown) tb_error({"ras: ", text});
    else errors++;
  endfunction

  // Pending events are those the trace has committed and the stack has not shown
  function automatic longint pending();
    return lvf_stack_events() - next_event;
  endfunction

`ifdef LVF_TB_NO_RAS
  initial present = 0;
`else
  function automatic logic [AddressBits-1:0] committed_entry(int k);
    return `LVF_TB_RAS.commit_stack_q[(int'(`LVF_TB_RAS.commit_ptr_q) - k + 2 * Entries) % Entries];
  endfunction

  // Registers after event n, the count included
  task automatic compare(longint n);
    int stack_depth, kind;
    longint pc;
    void'(lvf_stack_event(n, pc, kind, stack_depth));
    if (int'(`LVF_TB_RAS.commit_count_q) != count)
      mismatch($sformatf("after the %s at %h (event %0d), commit_count_q is %0d, expected %0d",
                         kind_name(kind), pc, n, `LVF_TB_RAS.commit_count_q, count));
    for (int k = 0; k < count && k < Entries; k++) begin
      logic [AddressBits-1:0] expected = AddressBits'(lvf_stack_entry(n, k));
      entries_compared++;
      if (committed_entry(k) !== expected) begin
        mismatch($sformatf("after the %s at %h (event %0d), entry %0d from the top is %h, expected %h (commit_ptr_q %0d, commit_count_q %0d)",
                           kind_name(kind), pc, n, k, committed_entry(k), expected, `LVF_TB_RAS.commit_ptr_q,
                           `LVF_TB_RAS.commit_count_q));
        break;
      end
    end
  endtask

  function automatic string kind_name(int kind);
    case (kind)
      1: return "call";
      2: return "return";
      default: return "pop then push";
    endcase
  endfunction

  // Take each committed push or pop in order and match it with the trace
  always @(posedge clk) begin
    if (!rst_n) begin
      next_event = 0;
      count = 0;
      compare_pending = 0;
      full_before = 0;
    end else begin
      if (compare_pending) compare(compare_event);
      compare_pending = 0;

      if (`LVF_TB_RAS.commit_push || `LVF_TB_RAS.commit_pop) begin
        longint pc;
        int kind, stack_depth, seen;
        seen = (`LVF_TB_RAS.commit_push ? 1 : 0) + (`LVF_TB_RAS.commit_pop ? 2 : 0);
        if (!lvf_stack_event(next_event, pc, kind, stack_depth)) begin
          mismatch($sformatf("committed %s of %h with no committed call or return left in the trace (event %0d)",
                             kind_name(seen), `LVF_TB_RAS.commit_push_addr, next_event));
        end else begin
          if (seen != kind)
            mismatch($sformatf("event %0d is a %s, the trace commits a %s at %h", next_event, kind_name(seen),
                               kind_name(kind), pc));
          if (kind & 2) count = count > 0 ? count - 1 : 0;
          if (kind & 1) begin
            count = count < Entries ? count + 1 : Entries;
            if (`LVF_TB_RAS.commit_push_addr !== AddressBits'(lvf_stack_entry(next_event, 0)))
              mismatch($sformatf("the call at %h pushes %h, expected %h", pc, `LVF_TB_RAS.commit_push_addr,
                                 AddressBits'(lvf_stack_entry(next_event, 0))));
          end
          if (kind == 1) pushes++;
          else if (kind == 2) pops++;
          else swaps++;
          if (count > deepest_count) deepest_count = count;
          compare_pending = 1;
          compare_event = next_event;
        end
        next_event++;
        events++;
      end

      // Cycles in which s1 waits for a free speculative slot
      if (`LVF_TB_RAS.full) full_cycles++;
      if (`LVF_TB_RAS.full && !full_before) begin
        full_episodes++;
        if (tb.backend.holding_commit()) held_full_episodes++;
      end
      full_before = `LVF_TB_RAS.full;
    end
  end
`endif

  // Wait until every committed call and return of the trace has been matched
  task automatic drain(int unsigned cycles);
    if (!present) return;
    for (int unsigned i = 0; i < cycles && (pending() != 0 || compare_pending); i++) @(posedge clk);
  endtask

  task automatic report();
    if (!present) begin
      $display("ras: committed return stack not checked, built with LVF_TB_NO_RAS (no return stack)");
      return;
    end
    $display("ras: %0d committed calls and returns matched with the trace (%0d calls, %0d returns, %0d pop then push), %0d entries compared, deepest count %0d",
             events, pushes, pops, swaps, entries_compared, deepest_count);
    $display("ras: s1 held for a free speculative slot in %0d cycles, %0d episodes", full_cycles, full_episodes);
    if (!tb.backend.done) $display("ras: the run stopped before the program's end, so calls and returns still waiting are not counted");
    else if (rst_n && pending() != 0)
      mismatch($sformatf("%0d committed calls and returns of the trace never reached the committed stack",
                         pending()));
  endtask

endmodule

`undef LVF_TB_RAS
