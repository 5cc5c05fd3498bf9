// Training write register

module lvf_train_write #(
    parameter int unsigned INDEX_W = 8,
    parameter int unsigned DATA_W  = 32
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  logic [INDEX_W-1:0] in_index,
    input  logic [ DATA_W-1:0] in_data,
    input  logic [ DATA_W-1:0] in_mask,
    output logic               out_valid,
    output logic [INDEX_W-1:0] out_index,
    output logic [ DATA_W-1:0] out_data,
    output logic [ DATA_W-1:0] out_mask
);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  // Hold the write for the next cycle
  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_index <= in_index;
      out_data  <= in_data;
      out_mask  <= in_mask;
    end
  end

endmodule
