// Top-level testbench definitions

package lvf_tb_pkg;

  // Reference model
  import "DPI-C" function int lvf_init(input string elf, input string trace, input int verbosity);
  import "DPI-C" function void lvf_reset();
  import "DPI-C" function void lvf_set_cycle(input longint now);
  import "DPI-C" function void lvf_set_ctrl(input int value);
  import "DPI-C" function void lvf_set_warmup(input int count);
  import "DPI-C" function void lvf_set_ras_check(input int on);
  import "DPI-C" function int lvf_errors();
  import "DPI-C" function longint lvf_symbol(input string name);
  import "DPI-C" function longint lvf_item_pc(input int index);
  import "DPI-C" function int lvf_committed_items();
  import "DPI-C" function int lvf_op_item(input int handle);
  import "DPI-C" function int lvf_item_count();
  import "DPI-C" function void lvf_report();
  import "DPI-C" function real lvf_branch_mispredict_percent();
  import "DPI-C" function longint lvf_branches();
  import "DPI-C" function void lvf_pc_stats(input longint pc, output longint count, output longint mispredicts);
  import "DPI-C" function void lvf_kind_stats(input int kind, output longint count, output longint mispredicts);
  import "DPI-C" function int lvf_op_stack_kind(input int handle);
  import "DPI-C" function longint lvf_stack_events();
  import "DPI-C" function int lvf_stack_event(input longint n, output longint pc, output int kind, output int depth);
  import "DPI-C" function longint lvf_stack_entry(input longint n, input int index);

  import "DPI-C" function int lvf_deliver(
    input longint pc, input int inst, input int raw, input bit rvc, input int fusion,
    input int inst2, input int raw2, input bit rvc2, input int ptr, input int offset,
    input bit exc, input int cause, input bit second_half, output int flags);
  import "DPI-C" function int lvf_check_start(input int handle, input longint start_pc);
  import "DPI-C" function int lvf_resolve(
    input int handle, input longint start_pc, input bit taken_valid, input int taken_offset,
    input longint next_pc, output longint target, output bit taken);
  import "DPI-C" function void lvf_redirect(
    input int handle, input int reason, output longint target, output bit fence_i,
    output bit sfence, output bit addr_valid, output longint addr, output bit asid_valid,
    output int asid, output int context_item);
  import "DPI-C" function longint lvf_context(input int index, input int field);
  import "DPI-C" function int lvf_commit(input int handle);

  // Memory and page tables for the peers
  import "DPI-C" function longint lvf_mem_read64(input longint paddr);
  import "DPI-C" function int lvf_mem_ok(input longint paddr);
  import "DPI-C" function void lvf_walk(
    input int mode, input longint root_ppn, input longint vpn, output longint ppn,
    output int level, output bit x, output bit u, output bit g, output int fault);
  import "DPI-C" function void lvf_note_axi_error(input longint paddr);
  import "DPI-C" function void lvf_note_walk_fault(input longint vpn);
  import "DPI-C" function longint lvf_line_store_cycle(input longint addr);
  import "DPI-C" function int lvf_target_class(input longint target, input int fusion, output int index);

  // Op flags from the model
  localparam int OP_CORRECT = 1 << 0;
  localparam int OP_CONTROL = 1 << 1;
  localparam int OP_TRAP = 1 << 2;
  localparam int OP_FLUSH_AFTER = 1 << 3;
  localparam int OP_END = 1 << 4;
  localparam int OP_TRANSIENT = 1 << 5;
  localparam int OP_VICTIM = 1 << 6;
  localparam int OP_BRANCH = 1 << 8;

  // Control-flow kinds of the model's resolution counts
  localparam int KIND_BRANCH = 0;
  localparam int KIND_RETURN = 1;
  localparam int KIND_INDIRECT = 2;
  localparam int KIND_JAL = 3;

  // Redirect reasons
  localparam int REASON_MISPREDICT = 0;
  localparam int REASON_TRAP = 1;
  localparam int REASON_VICTIM = 2;
  localparam int REASON_REPLAY = 3;
  localparam int REASON_TRANSIENT = 4;

  // Registers
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_PARITY_ERRORS = 12'h010;
  localparam logic [31:0] ID_VALUE = 32'h4C564645;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] CTRL_RESET = 32'h0000_03FF;
  localparam int CTRL_UOP_CACHE = 0;
  localparam int CTRL_FUSION = 8;

  localparam int INIT_CYCLES_MAX = 2048;

  // Predictions the back end read for live entries, for the scenario monitor
  typedef struct {
    int     ptr;
    longint start_pc;
    bit     taken_valid;
    int     taken_offset;
    longint next_pc;
  } prediction_t;

  prediction_t prediction_reads[$];

  // Errors found by the testbench itself
  int errors = 0;

  function automatic void tb_error(string text);
    $error("%s", text);
    errors++;
  endfunction

  // Key of an op by FTQ pointer and offset
  function automatic int op_key(int ptr, int offset);
    return ptr * 16 + offset;
  endfunction

  // Address of a program symbol, an error when the program has none
  function automatic longint program_symbol(string monitor, string name);
    longint value = lvf_symbol(name);
    if (value == 0) tb_error($sformatf("%s: the program has no symbol %s", monitor, name));
    return value;
  endfunction

  // Return a random number in [low, high]
  function automatic int unsigned pick(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  // Return 1 with a chance of percent in 100
  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

endpackage
