// ASAP7 fakeram7 behavioural model

module lvf_fakeram7_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write or read one word, the output holds between reads
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      // Spoil what an unknown access may have touched
      rd_out <= 'x;
      if (ce_in !== 1'b0 && we_in !== 1'b0) begin
        if ($isunknown(addr_in)) begin
          for (int unsigned i = 0; i < DEPTH; i++) begin
            mem[i] <= 'x;
          end
        end else begin
          mem[addr_in] <= 'x;
        end
      end
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
