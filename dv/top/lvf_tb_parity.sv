// Cache parity error injection

`define LVF_TB_ICACHE tb.dut.u_fetch_mem.u_icache
`define LVF_TB_DATA_RAM(b, w) \
  `LVF_TB_ICACHE.g_data_bank[b].g_way[w].u_data.gen_macros.gen_row[0].gen_column[0].gen_256x256.u_macro.u_model
`define LVF_TB_TAG_RAM(t, w, r, c) \
  `LVF_TB_ICACHE.g_tag_bank[t].g_way[w].u_tag.gen_macros.gen_row[r].gen_column[c].gen_64x21.u_macro.u_model

module lvf_tb_parity
  import lvf_tb_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             axi_arvalid,
    input logic             axi_arready,
    input logic [47:0]      axi_araddr,
    input logic [7:0]       dlv_valid,
    input logic             dlv_ready,
    input logic [7:0][63:0] dlv_pc,
    input logic [7:0][31:0] dlv_raw,
    input logic [7:0][1:0]  dlv_fusion,
    input logic [7:0][31:0] dlv_raw2,
    input logic [7:0]       dlv_exc_valid
);

  // Array shapes of the cache and of the macros its wrappers pick
  localparam int Banks = 2;
  localparam int Ways = 4;
  localparam int ChunkBits = 256;
  localparam int WordBits = 64;
  localparam int TagBits = 37;
  localparam int TagMacroRows = 2;
  localparam int TagMacroDepth = 64;
  localparam int TagMacroBits = 21;

  typedef enum {
    KIND_DATA,
    KIND_TAG,
    KIND_DATA_PARITY
  } kind_t;

  // Knobs
  string       mode = "";
  int unsigned count = 8;
  int unsigned interval = 200;
  int unsigned timeout = 20000;
  int unsigned start_items = 2000;
  bit          enabled = 0;
  kind_t       kind = KIND_DATA;

  // Program ranges that the injections aim at, and their lines
  string       range_names[2] = '{"parity_hot", "parity_partner"};
  longint      range_start[2];
  longint      range_end[2];
  longint      lines[$];

  // Current target, changed on falling edges only
  longint      target_line;
  longint      target_byte;
  int          target_set;
  int          target_bank;
  int          target_way;
  int          target_bit;
  int          target_row;
  int          target_column;
  int          target_address;
  int          probe_set;
  int          probe_tag_address;
  event        flip;

  // Window from the flip to the refetch, kept by the monitor
  bit          active = 0;
  bit          refetched;
  bit          overwritten;
  bit          filled;
  bit          second_line;
  int          reads;
  longint      flip_cycle;
  longint      refetch_cycle;
  longint      flipped_byte = -1;

  // Totals
  longint      cycle = 0;
  int          made = 0;
  int          skipped = 0;
  int          found = 0;
  int          bank1_made = 0;
  int          second_line_made = 0;
  int          tag_parity_made = 0;
  int          ops_checked = 0;
  int          ops_over_flips = 0;

  // Views of the arrays and of the macro ports
  logic [ChunkBits-1:0]    data_word [Banks][Ways];
  logic [ChunkBits/WordBits-1:0] check_word [Banks][Ways];
  logic                    data_read [Banks][Ways];
  logic                    data_write[Banks][Ways];
  logic [7:0]              data_address[Banks][Ways];
  logic [TagMacroBits-1:0] tag_piece [Banks][Ways][TagMacroRows][2];
  logic                    tag_read [Banks][Ways][TagMacroRows][2];
  logic                    tag_write[Banks][Ways][TagMacroRows][2];
  logic [5:0]              tag_address[Banks][Ways][TagMacroRows][2];

  // Probe the cache arrays, which a synthesized netlist does not name
`ifndef LVF_TB_NETLIST
  for (genvar b = 0; b < Banks; b++) begin : g_data_bank
    for (genvar w = 0; w < Ways; w++) begin : g_way
      assign data_word[b][w] = `LVF_TB_DATA_RAM(b, w).mem[probe_set];
      assign check_word[b][w] = `LVF_TB_ICACHE.g_data_bank[b].g_way[w].parity_q[probe_set];
      assign data_read[b][w] = `LVF_TB_DATA_RAM(b, w).ce_in && !`LVF_TB_DATA_RAM(b, w).we_in;
      assign data_write[b][w] = `LVF_TB_DATA_RAM(b, w).ce_in && `LVF_TB_DATA_RAM(b, w).we_in;
      assign data_address[b][w] = `LVF_TB_DATA_RAM(b, w).addr_in;

      // Flip with a nonblocking write, as the model's own process writes the array
      always @(flip) begin
        if (kind == KIND_DATA && target_bank == b && target_way == w)
          `LVF_TB_DATA_RAM(b, w).mem[target_set][target_bit] <= ~`LVF_TB_DATA_RAM(b, w).mem[target_set][target_bit];
        if (kind == KIND_DATA_PARITY && target_bank == b && target_way == w)
          `LVF_TB_ICACHE.g_data_bank[b].g_way[w].parity_q[target_set][target_bit] <=
              ~`LVF_TB_ICACHE.g_data_bank[b].g_way[w].parity_q[target_set][target_bit];
      end
    end
  end

  for (genvar t = 0; t < Banks; t++) begin : g_tag_bank
    for (genvar w = 0; w < Ways; w++) begin : g_way
      for (genvar r = 0; r < TagMacroRows; r++) begin : g_row
        for (genvar c = 0; c < 2; c++) begin : g_column
          assign tag_piece[t][w][r][c] = `LVF_TB_TAG_RAM(t, w, r, c).mem[probe_tag_address];
          assign tag_read[t][w][r][c] = `LVF_TB_TAG_RAM(t, w, r, c).ce_in && !`LVF_TB_TAG_RAM(t, w, r, c).we_in;
          assign tag_write[t][w][r][c] = `LVF_TB_TAG_RAM(t, w, r, c).ce_in && `LVF_TB_TAG_RAM(t, w, r, c).we_in;
          assign tag_address[t][w][r][c] = `LVF_TB_TAG_RAM(t, w, r, c).addr_in;

          always @(flip) begin
            if (kind == KIND_TAG && target_bank == t && target_way == w && target_row == r && target_column == c)
              `LVF_TB_TAG_RAM(t, w, r, c).mem[target_address][target_bit%TagMacroBits] <=
                  ~`LVF_TB_TAG_RAM(t, w, r, c).mem[target_address][target_bit%TagMacroBits];
          end
        end
      end
    end
  end

`endif

  // Bytes of the memory image, little-endian
  function automatic logic [63:0] image_bytes(longint address, int length);
    logic [127:0] pair;
    longint       base;
    base = address & ~longint'(7);
    pair = {lvf_mem_read64(base + 8), lvf_mem_read64(base)};
    return 64'(pair >> (8 * (address - base))) & ((64'd1 << (8 * length)) - 64'd1);
  endfunction

  function automatic logic [ChunkBits-1:0] image_chunk(longint address);
    logic [ChunkBits-1:0] chunk;
    for (int word = 0; word < ChunkBits / WordBits; word++)
      chunk[word*WordBits+:WordBits] = lvf_mem_read64(address + 8 * word);
    return chunk;
  endfunction

  function automatic logic [TagBits-1:0] tag_of(longint line);
    logic [TagBits-2:0] ppn;
    ppn = (TagBits - 1)'(line >> 12);
    return {^ppn, ppn};
  endfunction

  // Tag word of one way, as the probe addresses it
  function automatic logic [TagBits-1:0] probed_tag(int way);
    int bank = probe_set & 1;
    int row = (probe_set >> 1) / TagMacroDepth;
    return TagBits'({tag_piece[bank][way][row][1], tag_piece[bank][way][row][0]});
  endfunction

  // Range that overlaps bytes [low, high), or -1
  function automatic int range_of(longint low, longint high);
    for (int r = 0; r < 2; r++) if (low < range_end[r] && high > range_start[r]) return r;
    return -1;
  endfunction

  function automatic bit line_in_program(longint address);
    foreach (lines[i]) if (address >> 6 == lines[i] >> 6) return 1;
    return 0;
  endfunction

  // Watch the corrupted word, the refetch and the fill
  always @(posedge clk) begin
    cycle++;
    if (enabled && active) begin
      bit word_read;
      bit word_write;
      if (kind == KIND_TAG) begin
        word_read = tag_read[target_bank][target_way][target_row][target_column] &&
            tag_address[target_bank][target_way][target_row][target_column] == 6'(target_address);
        word_write = tag_write[target_bank][target_way][target_row][target_column] &&
            tag_address[target_bank][target_way][target_row][target_column] == 6'(target_address);
      end else begin
        word_read = data_read[target_bank][target_way] && data_address[target_bank][target_way] == 8'(target_set);
        word_write = data_write[target_bank][target_way] && data_address[target_bank][target_way] == 8'(target_set);
      end
      if (axi_arvalid && axi_arready && axi_araddr == 48'(target_line)) begin
        refetched = 1;
        refetch_cycle = cycle;
        active = 0;
      end else if (word_write) begin
        overwritten = 1;
        active = 0;
      end else if (word_read) begin
        reads++;

        // Bank 1 always reads line 0, so line 0 one set below makes this set line 1
        if (data_read[1][0] && data_address[1][0] == 8'(target_set - 1)) second_line = 1;
      end
    end
    if (enabled && refetched && !filled) begin
      for (int w = 0; w < Ways; w++) if (data_write[0][w] && data_address[0][w] == 8'(target_set)) filled = 1;
    end
    if (enabled && dlv_valid[0] && dlv_ready) check_delivered();
  end

  // Compare every op delivered from the program's lines with the memory image
  task automatic check_delivered();
    for (int lane = 0; lane < 8; lane++) begin
      longint pc;
      int     length;
      int     length2;
      if (!dlv_valid[lane] || dlv_exc_valid[lane]) continue;
      pc = longint'(dlv_pc[lane]);
      if (!line_in_program(pc)) continue;
      length = dlv_raw[lane][1:0] == 2'b11 ? 4 : 2;
      length2 = dlv_fusion[lane] == 0 ? 0 : (dlv_raw2[lane][1:0] == 2'b11 ? 4 : 2);
      ops_checked++;
      if (64'(dlv_raw[lane]) != image_bytes(pc, length))
        tb_error($sformatf("parity: op at %h delivered with %h, memory holds %h", pc, dlv_raw[lane],
                           image_bytes(pc, length)));
      if (length2 != 0 && 64'(dlv_raw2[lane]) != image_bytes(pc + length, length2))
        tb_error($sformatf("parity: second op of the pair at %h delivered with %h, memory holds %h", pc,
                           dlv_raw2[lane], image_bytes(pc + length, length2)));
      if (flipped_byte >= pc && flipped_byte < pc + length + length2) ops_over_flips++;
    end
  endtask

  // Pick the line, bank and bit of flip number index
  task automatic choose_target(int index);
    int bank;
    target_line = lines[index % lines.size()];
    target_set = int'((target_line >> 6) & 255);
    target_byte = -1;
    bank = (index / lines.size()) % 2;
    if (range_of(target_line + 32 * bank, target_line + 32 * bank + 32) < 0) bank = 1 - bank;
    if (kind == KIND_TAG) begin
      target_bank = target_set & 1;
      target_bit = (index % 3 == 0) ? TagBits - 1 : int'($urandom % (TagBits - 1));
      target_row = (target_set >> 1) / TagMacroDepth;
      target_address = (target_set >> 1) % TagMacroDepth;
      target_column = target_bit / TagMacroBits;
    end else begin
      longint low;
      longint high;
      int     range;
      target_bank = bank;
      range = range_of(target_line + 32 * bank, target_line + 32 * bank + 32);
      low = target_line + 32 * bank > range_start[range] ? target_line + 32 * bank : range_start[range];
      high = target_line + 32 * bank + 32 < range_end[range] ? target_line + 32 * bank + 32 : range_end[range];
      target_byte = low + longint'($urandom % (high - low));
      if (kind == KIND_DATA) target_bit = int'(8 * (target_byte - target_line - 32 * bank)) + int'($urandom % 8);
      else target_bit = int'((target_byte - target_line - 32 * bank) / 8);
    end
  endtask

  // Find the one way that holds the target line, or -1
  function automatic int find_way();
    int found = -1;
    int hits = 0;
    for (int w = 0; w < Ways; w++) begin
      if (probed_tag(w) === tag_of(target_line) && data_word[0][w] === image_chunk(target_line) &&
          data_word[1][w] === image_chunk(target_line + 32)) begin
        found = w;
        hits++;
      end
    end
    return hits == 1 ? found : -1;
  endfunction

  // Check that the array differs from the line in the target bit alone
  function automatic bit flip_seen();
    logic [ChunkBits-1:0] chunk;
    logic [TagBits-1:0]   tag;
    logic [ChunkBits/WordBits-1:0] check;
    case (kind)
      KIND_DATA: begin
        chunk = image_chunk(target_line + 32 * target_bank);
        chunk[target_bit] = ~chunk[target_bit];
        return data_word[target_bank][target_way] === chunk;
      end
      KIND_TAG: begin
        tag = tag_of(target_line);
        tag[target_bit] = ~tag[target_bit];
        return probed_tag(target_way) === tag;
      end
      default: begin
        chunk = image_chunk(target_line + 32 * target_bank);
        for (int k = 0; k < ChunkBits / WordBits; k++) check[k] = ^chunk[k*WordBits+:WordBits];
        check[target_bit] = ~check[target_bit];
        return check_word[target_bank][target_way] === check;
      end
    endcase
  endfunction

  task automatic read_counter(output logic [31:0] value);
    bit slverr;
    tb.apb.read(REG_PARITY_ERRORS, value, slverr);
    if (slverr) tb_error("parity: PARITY_ERRORS read answered with PSLVERR");
    @(negedge clk);
  endtask

  // Make the flips one at a time, each after the fill of the one before
  task automatic inject();
    longint stop_items = longint'(lvf_item_count()) * 9 / 10;
    logic [31:0] value;

    // Start once every target line is filled, so that no other fill is due in their sets
    while (lvf_committed_items() < int'(start_items)) @(negedge clk);
    for (int index = 0; made < count; index++) begin
      repeat (interval) @(negedge clk);

      // Leave iterations after the last flip, so its line is fetched again
      if (longint'(lvf_committed_items()) > stop_items) break;

      // Pick a target and find the way that holds it
      choose_target(index);
      probe_set = target_set;
      probe_tag_address = (target_set >> 1) % TagMacroDepth;
      @(negedge clk);
      target_way = find_way();
      if (target_way < 0) begin
        skipped++;
        if (skipped > 4 * count) begin
          tb_error($sformatf("parity: line %h not found in exactly one way, %0d tries failed", target_line, skipped));
          break;
        end
        continue;
      end

      // Flip and open the window
      reads = 0;
      refetched = 0;
      overwritten = 0;
      filled = 0;
      second_line = 0;
      flip_cycle = cycle;
      active = 1;
      ->flip;
      if (kind == KIND_DATA) flipped_byte = target_byte;
      @(negedge clk);
      if (!flip_seen()) tb_error($sformatf("parity: flip %0d did not reach the array", made));
      made++;
      if (kind == KIND_TAG && target_bit == TagBits - 1) tag_parity_made++;
      if (kind != KIND_TAG && target_bank == 1) bank1_made++;
      $display("parity: flip %0d at cycle %0d: %s line %h set %0d way %0d bank %0d bit %0d", made, flip_cycle,
               mode, target_line, target_set, target_way, target_bank, target_bit);

      // Wait for the refetch, then for its fill
      while (active && cycle - flip_cycle < timeout) @(negedge clk);
      if (active) begin
        tb_error($sformatf("parity: line %h not read again from the L2 within %0d cycles of flip %0d (%0d reads)",
                           target_line, timeout, made, reads));
        active = 0;
        break;
      end
      if (overwritten) begin
        tb_error($sformatf("parity: corrupted word of line %h rewritten by a fill before the line was read again",
                           target_line));
        break;
      end
      if (reads == 0) tb_error($sformatf("parity: line %h read again from the L2 before its corrupted word was read",
                                         target_line));
      while (!filled && cycle - flip_cycle < timeout) @(negedge clk);
      if (!filled) tb_error($sformatf("parity: refetched line %h not filled within %0d cycles", target_line, timeout));

      // The corrupted way was dropped by one lookup, which is one parity event
      found++;
      if (second_line) second_line_made++;
      read_counter(value);
      $display("parity: flip %0d refetched %0d cycles after the flip, %0d reads, PARITY_ERRORS %0d, expected %0d",
               made, refetch_cycle - flip_cycle, reads, value, found);
      if (value != found)
        tb_error($sformatf("parity: PARITY_ERRORS %0d after flip %0d, expected %0d", value, made, found));
    end
  endtask

  initial begin
    if ($value$plusargs("parity_inject=%s", mode)) begin
      void'($value$plusargs("parity_count=%d", count));
      void'($value$plusargs("parity_interval=%d", interval));
      void'($value$plusargs("parity_timeout=%d", timeout));
      void'($value$plusargs("parity_start_items=%d", start_items));
      case (mode)
        "none": kind = KIND_DATA;
        "data": kind = KIND_DATA;
        "tag": kind = KIND_TAG;
        "data_parity": kind = KIND_DATA_PARITY;
        default: tb_error($sformatf("parity: unknown +parity_inject=%s", mode));
      endcase
`ifdef LVF_TB_NETLIST
      tb_error("parity: injection needs the RTL arrays, and this build runs a netlist");
`endif
      enabled = 1;
      wait (tb.running);
      @(negedge clk);

      // The counter reads share the APB with CTRL writes and resets
      if (tb.resets != 0 || tb.ctrl_toggle_permille != 0)
        tb_error("parity: +parity_inject cannot run with +resets or +ctrl_toggle_permille");

      // Collect the lines of both ranges
      for (int r = 0; r < 2; r++) begin
        range_start[r] = lvf_symbol(range_names[r]);
        range_end[r] = lvf_symbol({range_names[r], "_end"});
        if (range_start[r] <= 0 || range_end[r] <= range_start[r]) begin
          tb_error($sformatf("parity: the program has no %s range", range_names[r]));
          range_end[r] = range_start[r];
        end
        for (longint line = range_start[r] & ~longint'(63); line < range_end[r]; line += 64) lines.push_back(line);
      end
      if (mode != "none" && lines.size() != 0) inject();
    end
  end

  // Check the count at the end of the run
  task automatic finish();
    logic [31:0] value;
    if (!enabled) return;
    if (active) tb_error($sformatf("parity: flip %0d of line %h still waiting for its refetch", made, target_line));
    read_counter(value);
    $display("parity: %0d ops from the target lines compared with memory, %0d of them over a flipped byte",
             ops_checked, ops_over_flips);
    if (mode == "none") begin
      $display("parity: no flips, PARITY_ERRORS %0d", value);
      if (value != 0) tb_error($sformatf("parity: PARITY_ERRORS %0d in a run without flips", value));
    end else begin
      $display("parity: %0d of %0d flips made, %0d targets skipped, %0d in data bank 1, %0d read as line 1 of a window",
               made, count, skipped, bank1_made, second_line_made);
      $display("parity: PARITY_ERRORS %0d, expected %0d", value, found);
      if (made < count) tb_error($sformatf("parity: %0d of %0d flips made", made, count));
      if (value != found) tb_error($sformatf("parity: PARITY_ERRORS %0d, expected %0d", value, found));
      if (kind != KIND_TAG && bank1_made == 0) tb_error("parity: no flip in data bank 1");
      if (kind == KIND_TAG && tag_parity_made == 0) tb_error("parity: no flip of a tag parity bit");
      if (second_line_made == 0) tb_error("parity: no flipped word read as line 1 of a window");
      if (kind == KIND_DATA && ops_over_flips == 0) tb_error("parity: no op delivered over a flipped byte");
    end
  endtask

endmodule

`undef LVF_TB_TAG_RAM
`undef LVF_TB_DATA_RAM
`undef LVF_TB_ICACHE
