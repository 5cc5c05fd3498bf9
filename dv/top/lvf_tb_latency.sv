// Redirect latency by case

module lvf_tb_latency
  import lvf_tb_pkg::*;
();

  localparam int CASE_PLAIN = 0;
  localparam int CASE_FUSED = 1;
  localparam int CASE_CONTROL = 2;
  localparam int CASE_OVERRIDE = 3;
  localparam int CASE_LINE_1 = 4;
  localparam int CASE_OP_0 = 5;
  localparam int CASES = 13;

  typedef struct {
    longint latency;
    int     handle;
    int     kind;
    int     index;
  } override_wait_t;

  // Knobs
  bit        cases_on = 0;
  string     override_symbol = "override_block";
  longint    override_pc = -1;

  // State
  longint    count[CASES];
  longint    worst[CASES];
  longint    worst_pc[CASES];
  longint    histogram[CASES][9];
  int        verbosity = 0;
  bit        want_handle = 0;
  override_wait_t wanted;
  override_wait_t waits[$];
  longint    override_predicted_taken = 0;
  longint    override_unread = 0;
  longint    index_unknown = 0;
  longint    classified = 0;

  initial begin
    void'($value$plusargs("latency_cases=%d", cases_on));
    void'($value$plusargs("latency_override=%s", override_symbol));
    void'($value$plusargs("latency_verbose=%d", verbosity));
    foreach (count[i]) begin
      count[i] = 0;
      worst[i] = 0;
      worst_pc[i] = 0;
    end
    foreach (histogram[i, j]) histogram[i][j] = 0;
  end

  function automatic string case_name(int which);
    case (which)
      CASE_PLAIN: return "first op plain";
      CASE_FUSED: return "first op a fused pair";
      CASE_CONTROL: return "first op a branch or jump";
      CASE_OVERRIDE: return "s3 override in the release cycle";
      CASE_LINE_1: return "target in line 1 (op 8 to 15 of its window)";
      default: return $sformatf("target at op %0d of a line", which - CASE_OP_0);
    endcase
  endfunction

  function automatic void add(int which, longint latency, longint pc);
    count[which]++;
    histogram[which][latency > 8 ? 8 : latency]++;
    if (latency > worst[which]) begin
      worst[which] = latency;
      worst_pc[which] = pc;
    end
  endfunction

  // Classify a measured redirect by the first op at its target in the image
  function automatic void measured(longint target, longint latency, longint first_hit, longint gap);
    int index;
    int kind;
    if (!cases_on) return;
    if (override_pc < 0) begin
      override_pc = lvf_symbol(override_symbol);
      if (override_pc == 0) tb_error($sformatf("latency: the program has no symbol %s", override_symbol));
    end
    kind = lvf_target_class(target, int'(tb.ctrl_value[CTRL_FUSION]), index);
    classified++;
    if (verbosity > 0)
      $display("latency: %0d cycles to %h, first hit in cycle %0d, class %0d, op %0d of its window, %0d cycles after the redirect before",
               latency, target, first_hit, kind, index, gap);
    if (index < 0) index_unknown++;

    // Wait for the final prediction of a redirect to override_block
    if (target == override_pc) begin
      want_handle = 1;
      wanted = '{latency, -1, kind, index};
    end else begin
      add_classes(target, latency, kind, index);
    end
  endfunction

  function automatic void add_classes(longint target, longint latency, int kind, int index);
    add(kind == 1 ? CASE_FUSED : kind == 2 ? CASE_CONTROL : CASE_PLAIN, latency, target);

    // Keep fused first ops out of the position cases, which their own case covers
    if (kind == 1) return;
    if (index >= 8) add(CASE_LINE_1, latency, target);
    if (index >= 0) add(CASE_OP_0 + index % 8, latency, target);
  endfunction

  // Keep the handle of the measured op at override_block
  function automatic void delivered(int handle, longint pc, int flags);
    if (want_handle && pc == override_pc && (flags & OP_CORRECT)) begin
      wanted.handle = handle;
      waits.push_back(wanted);
      want_handle = 0;
    end
  endfunction

  function automatic void redirected();
    want_handle = 0;
  endfunction

  // The final prediction of an entry that starts at override_block. Not
  // taken means that s3 overrode the bimodal direction of its branch, and
  // the redirect counts for that case alone.
  function automatic void start_read(int handle, bit taken_valid);
    foreach (waits[i]) begin
      if (waits[i].handle != handle) continue;
      if (!taken_valid) begin
        add(CASE_OVERRIDE, waits[i].latency, override_pc);
      end else begin
        override_predicted_taken++;
        add_classes(override_pc, waits[i].latency, waits[i].kind, waits[i].index);
      end
      waits.delete(i);
      return;
    end
  endfunction

  function automatic void reset();
    override_unread += waits.size();
    waits.delete();
    want_handle = 0;
  endfunction

  // Print each case and fail a case that was never reached or is too slow
  function automatic void report(int unsigned limit);
    if (!cases_on) return;
    override_unread += waits.size();
    waits.delete();
    for (int which = 0; which < CASES; which++) begin
      $display("latency: %s: %0d redirects, at most %0d cycles (first at %h), target at most %0d", case_name(which),
               count[which], worst[which], worst_pc[which], limit);
      begin
        string line = "";
        for (int cycles = 0; cycles <= 8; cycles++)
          if (histogram[which][cycles] != 0) line = {line, $sformatf(" %0d%s: %0d", cycles, cycles == 8 ? "+" : "",
                                                                      histogram[which][cycles])};
        $display("latency:   redirects by cycles%s", line);
      end
      if (count[which] == 0) tb_error($sformatf("latency: case '%s' was never reached", case_name(which)));
      else if (worst[which] > limit) tb_error($sformatf("latency: case '%s' above target", case_name(which)));
    end
    $display("latency: %0d redirects classified, %0d with no op index in their window", classified, index_unknown);
    $display("latency: redirects to %s predicted taken (no s3 override) %0d, not read before a flush %0d",
             override_symbol, override_predicted_taken, override_unread);
  endfunction

endmodule
