// Micro-op refills after PMP changes

`define LVF_TB_UOP_CHECKER tb.dut.u_ifu.u_uop_cache.u_uop_checker
`define LVF_TB_IFU_CHECKER tb.dut.u_ifu.u_ifu_checker

module lvf_tb_uop_key
  import lvf_tb_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              rd_valid,
    input logic [15:0][7:0]  rd_pmpcfg,
    input logic [15:0][53:0] rd_pmpaddr
);

  localparam int Ways = 8;
  localparam int SetShift = 5;
  localparam int SetMask = 31;

  // Knobs
  int        reach_min = 0;
  int        verbosity = 0;

  // State
  int        block_set = -1;
  bit        ready = 0;
  bit        checked = 0;
  logic [15:0][7:0]  pmpcfg_last = '0;
  logic [15:0][53:0] pmpaddr_last = '0;
  bit        in_epoch = 0;
  int        epoch_writes = 0;
  logic [1:0] epoch_banks = '0;
  longint    clears = 0;
  longint    refilled = 0;
  longint    now = 0;

  initial begin
    void'($value$plusargs("uop_key_reach=%d", reach_min));
    void'($value$plusargs("uop_key_verbose=%d", verbosity));
  end

  function automatic void setup();
    longint first = program_symbol("uop_key", "fill_key_first");
    longint second = program_symbol("uop_key", "fill_key_second");
    block_set = int'(first >> SetShift) & SetMask;
    if ((int'(second >> SetShift) & SetMask) != block_set)
      tb_error($sformatf("uop_key: fill_key_first at %h and fill_key_second at %h are in different sets", first, second));
    ready = 1;
  endfunction

  // Close an epoch: both blocks were filled again when the set took at least
  // three line writes, in both banks
  function automatic void close_epoch();
    if (!in_epoch) return;
    if (epoch_writes >= 3 && epoch_banks == 2'b11) refilled++;
    in_epoch = 0;
  endfunction

  always @(posedge clk) begin
    now++;
    if (reach_min != 0 && !ready) setup();
    if (reach_min != 0 && tb.backend.done && !checked) report();
    if (reach_min == 0 || !rst_n) begin
      in_epoch = 0;
      pmpcfg_last = '0;
      pmpaddr_last = '0;
    end else begin
      // Count the line writes of the blocks' set
      if (`LVF_TB_UOP_CHECKER.write_valid && int'(`LVF_TB_UOP_CHECKER.write_set) == block_set) begin
        automatic int way = int'(`LVF_TB_UOP_CHECKER.write_way);
        if (in_epoch) begin
          epoch_writes++;
          epoch_banks[way / 4] = 1'b1;
        end
        if (verbosity > 0)
          $display("uop_key: %0d write of way %0d in set %0d, valid %b, keys %h %h %h %h %h %h %h %h", now, way,
                   block_set, `LVF_TB_UOP_CHECKER.valid_lines[Ways*block_set+:Ways],
                   `LVF_TB_UOP_CHECKER.key_lines[Ways*block_set+0], `LVF_TB_UOP_CHECKER.key_lines[Ways*block_set+1],
                   `LVF_TB_UOP_CHECKER.key_lines[Ways*block_set+2], `LVF_TB_UOP_CHECKER.key_lines[Ways*block_set+3],
                   `LVF_TB_UOP_CHECKER.key_lines[Ways*block_set+4], `LVF_TB_UOP_CHECKER.key_lines[Ways*block_set+5],
                   `LVF_TB_UOP_CHECKER.key_lines[Ways*block_set+6], `LVF_TB_UOP_CHECKER.key_lines[Ways*block_set+7]);
      end

      // Print the blocks of the set that complete the check stage
      if (verbosity > 0 && `LVF_TB_IFU_CHECKER.f5_done &&
          (int'(`LVF_TB_IFU_CHECKER.f5_start_pc >> SetShift) & SetMask) == block_set)
        $display("uop_key: %0d block %h completes from the %s, skip %0d", now, `LVF_TB_IFU_CHECKER.f5_start_pc,
                 `LVF_TB_IFU_CHECKER.f5_from_uop ? "micro-op cache" : "cache path", `LVF_TB_IFU_CHECKER.f5_skip);

      // A redirect with new PMP values clears every line and starts an epoch
      if (rd_valid && (rd_pmpcfg != pmpcfg_last || rd_pmpaddr != pmpaddr_last)) begin
        close_epoch();
        clears++;
        in_epoch = 1;
        epoch_writes = 0;
        epoch_banks = '0;
        if (verbosity > 0) $display("uop_key: %0d redirect with new PMP values", now);
      end
      if (rd_valid) begin
        pmpcfg_last = rd_pmpcfg;
        pmpaddr_last = rd_pmpaddr;
      end
    end
  end

  function automatic void report();
    close_epoch();
    $display("uop_key: %0d redirects with new PMP values, %0d of them followed by refills of both blocks in set %0d (at least %0d)",
             clears, refilled, block_set, reach_min);
    if (refilled < reach_min) tb_error("uop_key: too few PMP changes were followed by refills of both blocks");
    checked = 1;
  endfunction

  // A run that ends before the program does is a failure
  final begin
    if (reach_min != 0 && !checked) $error("uop_key: the run ended before the program did, so nothing was counted");
  end

endmodule

bind tb lvf_tb_uop_key uop_key (
    .clk       (clk),
    .rst_n     (rst_n),
    .rd_valid  (rd_valid),
    .rd_pmpcfg (rd_pmpcfg),
    .rd_pmpaddr(rd_pmpaddr)
);
