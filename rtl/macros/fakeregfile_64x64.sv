// ASAP7 fakeregfile 64x64 model

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned Depth = 64;

  logic [63:0] mem[Depth];

  // Read one word, the output holds between reads
  always_ff @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  // Write the bits that the mask selects
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      // Spoil what an unknown write may have touched
      if (wen_in !== 1'b0) begin
        if ($isunknown(waddr_in)) begin
          for (int unsigned i = 0; i < Depth; i++) begin
            mem[i] <= 'x;
          end
        end else begin
          mem[waddr_in] <= 'x;
        end
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
