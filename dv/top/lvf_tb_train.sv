// Training packets against the blocks the back end committed

`define LVF_TB_TAGE_SC tb.dut.u_bpu.u_tage_sc

module lvf_tb_train
  import lvf_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  localparam int AddressBits = 50;
  localparam int ErrorsShown = 10;

  // Start PCs of committed blocks not yet trained, oldest first
  longint blocks[$];
  longint committed_blocks = 0;
  longint packets = 0;
  longint branch_slots = 0;
  int     mismatches = 0;
  bit     present = 1;

  function automatic void mismatch(string text);
    mismatches++;
    if (mismatches <= ErrorsShown) tb_error({"train: ", text});
    else errors++;
  endfunction

  // Called by the back end for the first committed op of each block
  function automatic void block_committed(longint start_pc);
    blocks.push_back(start_pc);
    committed_blocks++;
  endfunction

`ifdef LVF_TB_NO_TAGE
  initial present = 0;
`else
  // Each packet must be the oldest committed block not yet trained
  always @(posedge clk) begin
    if (!rst_n) begin
      blocks.delete();
    end else if (`LVF_TB_TAGE_SC.train_valid) begin
      packets++;
      branch_slots += $countones(`LVF_TB_TAGE_SC.train_br_valid);
      if (blocks.size() == 0) begin
        mismatch($sformatf("training packet for %h with no committed block waiting", `LVF_TB_TAGE_SC.train_pc));
      end else begin
        if (`LVF_TB_TAGE_SC.train_pc !== AddressBits'(blocks[0]))
          mismatch($sformatf("training packet for %h, the oldest committed block not trained starts at %h",
                             `LVF_TB_TAGE_SC.train_pc, AddressBits'(blocks[0])));
        void'(blocks.pop_front());
      end
    end
  end
`endif

  task automatic drain(int unsigned cycles);
    if (!present) return;
    for (int unsigned i = 0; i < cycles && blocks.size() > 1; i++) @(posedge clk);
  endtask

  task automatic report();
    if (!present) begin
      $display("train: training packets not checked, built with LVF_TB_NO_TAGE (no TAGE-SC)");
      return;
    end
    $display("train: %0d blocks with committed ops, %0d training packets in commit order, %0d branch slots trained",
             committed_blocks, packets, branch_slots);

    // The block of the last committed op can hold ops after it that never
    // commit, so its entry never completes and it is not trained
    if (blocks.size() == 1) $display("train: the block of the last committed op, at %h, is still open", blocks[0]);
    if (!tb.backend.done) $display("train: the run stopped before the program's end, so blocks still waiting are not counted");
    else if (rst_n && blocks.size() > 1)
      mismatch($sformatf("%0d blocks with committed ops never trained, the first at %h", blocks.size() - 1,
                         blocks[0]));
  endtask

endmodule

`undef LVF_TB_TAGE_SC
