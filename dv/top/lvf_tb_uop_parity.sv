// Micro-op cache parity error injection

`define LVF_TB_UOP tb.dut.u_ifu.u_uop_cache
`define LVF_TB_UOP_DATA(b, c) \
  `LVF_TB_UOP.g_data_bank[b].g_slice[0].u_data.gen_macros.gen_row[0].gen_column[c].gen_128x64.u_macro.u_model
`define LVF_TB_UOP_TAG(c) \
  `LVF_TB_UOP.u_tags.gen_macros.gen_row[0].gen_column[c].gen_32x46.u_macro.u_model

module lvf_tb_uop_parity
  import lvf_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  localparam int Ways = 8;
  localparam int TagColumns = 12;
  localparam int TagColumnBits = 46;
  localparam logic [11:0] REG_UOP_PARITY_ERRORS = 12'h1C0;

  // Knobs
  string       kind = "data";
  int unsigned flips = 0;
  int unsigned set_index = 31;
  int unsigned timeout = 4000;

  // Flip requests, carried out in the generate blocks below
  bit          flip_data[2];
  bit          flip_tag;
  int          flip_word;
  int          flip_bit;
  int          flips_made = 0;
  int          drops_seen = 0;
  int          rewrites = 0;
  int          attempts = 0;
  int          flip_way;
  bit          checked = 0;

  logic [Ways-1:0] valid;
  for (genvar w = 0; w < Ways; w++) begin : g_valid
    assign valid[w] = `LVF_TB_UOP.u_state.valid_q[8 * set_index + w];
  end

  // Current value of the targeted bit, to see a fill write over a flip
  function automatic logic target_bit();
    if (kind != "tag") return flip_way / 4 == 0 ? `LVF_TB_UOP_DATA(0, 0).mem[flip_word][0] :
                                                  `LVF_TB_UOP_DATA(1, 0).mem[flip_word][0];
    case (flip_bit / TagColumnBits)
        0: return `LVF_TB_UOP_TAG(0).mem[flip_word][flip_bit % TagColumnBits];
        1: return `LVF_TB_UOP_TAG(1).mem[flip_word][flip_bit % TagColumnBits];
        2: return `LVF_TB_UOP_TAG(2).mem[flip_word][flip_bit % TagColumnBits];
        3: return `LVF_TB_UOP_TAG(3).mem[flip_word][flip_bit % TagColumnBits];
        4: return `LVF_TB_UOP_TAG(4).mem[flip_word][flip_bit % TagColumnBits];
        5: return `LVF_TB_UOP_TAG(5).mem[flip_word][flip_bit % TagColumnBits];
        6: return `LVF_TB_UOP_TAG(6).mem[flip_word][flip_bit % TagColumnBits];
        7: return `LVF_TB_UOP_TAG(7).mem[flip_word][flip_bit % TagColumnBits];
        8: return `LVF_TB_UOP_TAG(8).mem[flip_word][flip_bit % TagColumnBits];
        9: return `LVF_TB_UOP_TAG(9).mem[flip_word][flip_bit % TagColumnBits];
        10: return `LVF_TB_UOP_TAG(10).mem[flip_word][flip_bit % TagColumnBits];
        11: return `LVF_TB_UOP_TAG(11).mem[flip_word][flip_bit % TagColumnBits];
      default: return 1'bx;
    endcase
  endfunction

  // Flip bit 0 of the line, the parity bit of op 0, in column 0 of a bank
  for (genvar b = 0; b < 2; b++) begin : g_data
    always @(posedge clk) begin
      if (flip_data[b]) begin
        `LVF_TB_UOP_DATA(b, 0).mem[flip_word][0] <= ~`LVF_TB_UOP_DATA(b, 0).mem[flip_word][0];
        flip_data[b] = 0;
      end
    end
  end

  // Flip the parity bit of one tag entry, in whichever column holds it
  for (genvar c = 0; c < TagColumns; c++) begin : g_tag
    always @(posedge clk) begin
      if (flip_tag && flip_bit / TagColumnBits == c) begin
        `LVF_TB_UOP_TAG(c).mem[flip_word][flip_bit % TagColumnBits] <=
            ~`LVF_TB_UOP_TAG(c).mem[flip_word][flip_bit % TagColumnBits];
      end
    end
  end
  always @(posedge clk) if (flip_tag) flip_tag <= 0;

  task automatic read_parity(output longint uop_count, output longint all_count);
    logic [31:0] data;
    bit slverr;
    tb.apb.read(REG_UOP_PARITY_ERRORS, data, slverr);
    if (slverr) tb_error("uop_parity: UOP_PARITY_ERRORS answered with PSLVERR");
    uop_count = longint'(data);
    tb.apb.read(REG_PARITY_ERRORS, data, slverr);
    all_count = longint'(data);
  endtask

  // Wait until the set holds the hot block's lines and they stay put
  task automatic wait_lines(output int way);
    longint start = tb.cycle;
    int steady = 0;
    logic [Ways-1:0] last = '0;
    way = -1;
    while (tb.cycle - start < timeout) begin
      @(posedge clk);
      steady = valid == last ? steady + 1 : 0;
      last = valid;
      if (valid != 0 && steady >= 16) begin
        for (int w = Ways - 1; w >= 0; w--) if (valid[w]) way = w;
        return;
      end
    end
    tb_error($sformatf("uop_parity: set %0d held no steady valid line (valid %b)", set_index, valid));
  endtask

  initial begin
    void'($value$plusargs("uop_parity=%s", kind));
    void'($value$plusargs("uop_parity_flips=%d", flips));
    void'($value$plusargs("uop_parity_set=%d", set_index));
    void'($value$plusargs("uop_parity_timeout=%d", timeout));
    if (flips != 0) run();
  end

  task automatic run();
    longint uop_before, all_before, uop_after, all_after;
    int way;
    wait (tb.running);
    wait_lines(way);
    if (way < 0) return;
    read_parity(uop_before, all_before);
    $display("uop_parity: %s flips into set %0d, counters at %0d and %0d", kind, set_index, uop_before, all_before);
    while (flips_made < flips && attempts < 10 * flips && errors == 0) begin
      longint start;
      logic original;
      wait_lines(way);
      if (way < 0) return;

      // Flip at a random point of the loop
      repeat (pick(0, 12)) @(posedge clk);
      if (!valid[way]) continue;
      // Aim at the parity bit, note its value, then flip it
      flip_way = way;
      flip_word = kind == "tag" ? set_index : 4 * set_index + way % 4;
      flip_bit = kind == "tag" ? 64 * way : 0;
      @(posedge clk);
      original = target_bit();
      attempts++;
      if (kind == "tag") flip_tag = 1;
      else flip_data[way / 4] = 1;
      flips_made++;
      if (tb.verbosity > 0) $display("uop_parity: flip %0d in way %0d at cycle %0d", flips_made, way, tb.cycle);

      // The next lookup must find the error and drop the line. A fill that
      // writes the word first undoes the flip, which is then made again.
      start = tb.cycle;
      @(posedge clk);
      @(posedge clk);
      while (valid[way] && target_bit() != original && tb.cycle - start < timeout) @(posedge clk);
      if (valid[way] && target_bit() == original) begin
        rewrites++;
        flips_made--;
        continue;
      end
      if (valid[way]) begin
        tb_error($sformatf("uop_parity: flipped line in way %0d still valid after %0d cycles", way, timeout));
        return;
      end
      drops_seen++;
    end
    repeat (8) @(posedge clk);
    read_parity(uop_after, all_after);
    $display("uop_parity: %0d flips, %0d undone by a fill and made again, %0d lines dropped, UOP_PARITY_ERRORS +%0d, PARITY_ERRORS +%0d",
             flips_made, rewrites, drops_seen, uop_after - uop_before, all_after - all_before);
    if (flips_made != flips) tb_error($sformatf("uop_parity: %0d of %0d flips dropped a line in %0d attempts", flips_made, flips, attempts));

    // Every flip that dropped a line counts once. A flip undone by a fill
    // may or may not have been found first, so with one the count lies
    // between the lines dropped and the flips made.
    if (rewrites == 0 && uop_after - uop_before != drops_seen)
      tb_error($sformatf("uop_parity: UOP_PARITY_ERRORS rose by %0d, expected %0d, one per dropped line",
                         uop_after - uop_before, drops_seen));
    else if (uop_after - uop_before < drops_seen || uop_after - uop_before > attempts)
      tb_error($sformatf("uop_parity: UOP_PARITY_ERRORS rose by %0d, expected %0d to %0d",
                         uop_after - uop_before, drops_seen, attempts));
    if (all_after - all_before != uop_after - uop_before)
      tb_error($sformatf("uop_parity: PARITY_ERRORS rose by %0d, UOP_PARITY_ERRORS by %0d, with no instruction cache flip",
                         all_after - all_before, uop_after - uop_before));
    checked = 1;
  endtask

  // A run that ends before the flips and the counter check is a failure
  final begin
    if (flips != 0 && !checked)
      $error("uop_parity: the run ended after %0d of %0d flips, before the counters were checked", flips_made, flips);
  end

endmodule

bind tb lvf_tb_uop_parity uop_parity (.clk(clk), .rst_n(rst_n));
