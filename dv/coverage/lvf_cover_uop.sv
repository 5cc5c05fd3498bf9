// Micro-op cache cover points

module lvf_cover_uop (
    input logic clk,
    input logic rst_n,
    input logic decide,
    input logic tag_parity,
    input logic data_parity
);

  default clocking @(posedge clk);
  endclocking

  // Parity errors of each micro-op array
  uop_tag_parity :
  cover property (rst_n && decide && tag_parity);
  uop_data_parity :
  cover property (rst_n && decide && data_parity);

endmodule
