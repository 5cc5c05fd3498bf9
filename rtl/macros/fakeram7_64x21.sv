// ASAP7 fakeram7 64x21 model

module fakeram7_64x21 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [20:0] wd_in,
    output logic [20:0] rd_out
);

  localparam int unsigned Depth = 64;

  logic [20:0] mem[Depth];

  // Write or read one word, the output holds between reads
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      // Spoil what an unknown access may have touched
      rd_out <= 'x;
      if (ce_in !== 1'b0 && we_in !== 1'b0) begin
        if ($isunknown(addr_in)) begin
          for (int unsigned i = 0; i < Depth; i++) begin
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
