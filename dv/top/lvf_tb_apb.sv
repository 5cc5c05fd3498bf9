// APB driver

module lvf_tb_apb
  import lvf_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    output logic        apb_psel,
    output logic        apb_penable,
    output logic        apb_pwrite,
    output logic [11:0] apb_paddr,
    output logic [31:0] apb_pwdata,
    output logic [ 3:0] apb_pstrb,
    input  logic [31:0] apb_prdata,
    input  logic        apb_pready,
    input  logic        apb_pslverr
);

  int accesses = 0;

  initial begin
    apb_psel = 0;
    apb_penable = 0;
    apb_pwrite = 0;
    apb_paddr = 0;
    apb_pwdata = 0;
    apb_pstrb = 0;
  end

  // One transfer: setup phase, then access phase until PREADY
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    int wait_cycles = 0;
    apb_psel <= 1;
    apb_penable <= 0;
    apb_pwrite <= write;
    apb_paddr <= addr;
    apb_pwdata <= write ? wdata : 32'h0;
    apb_pstrb <= write ? strb : 4'h0;
    @(posedge clk);
    apb_penable <= 1;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!apb_pready && wait_cycles < 16);
    if (wait_cycles != 1) tb_error($sformatf("apb: access to %h took %0d wait states, expected none", addr, wait_cycles - 1));
    rdata = apb_prdata;
    slverr = apb_pslverr;
    apb_psel <= 0;
    apb_penable <= 0;
    accesses++;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hF,
                       output bit slverr);
    logic [31:0] unused;
    transfer(1, addr, data, strb, unused, slverr);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output bit slverr);
    transfer(0, addr, 32'h0, 4'h0, data, slverr);
  endtask

endmodule
