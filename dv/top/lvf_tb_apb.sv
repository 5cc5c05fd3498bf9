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

  typedef struct packed {
    logic        select;
    logic        enable;
    logic        write;
    logic [11:0] address;
    logic [31:0] data;
    logic [3:0]  strobe;
  } bus_t;

  int   accesses = 0;
  bus_t bus = '0;

  // Copy the bus state to the ports
  // A transfer that ends and the next one that starts set PSEL and PENABLE in
  // the same time step. Only this process writes the ports, once per change,
  // because Verilator 5.052 keeps the first of two non-blocking writes to one
  // variable in one time step from a suspended process, not the last.
  initial begin
    {apb_psel, apb_penable, apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb} = '0;
    forever begin
      @(bus);
      {apb_psel, apb_penable, apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb} <= bus;
    end
  end

  // One transfer: setup phase, then access phase until PREADY
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    int wait_cycles = 0;
    bus = '{select: 1, enable: 0, write: write, address: addr, data: write ? wdata : 32'h0,
            strobe: write ? strb : 4'h0};
    @(posedge clk);
    bus.enable = 1;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!apb_pready && wait_cycles < 16);
    if (wait_cycles != 1) tb_error($sformatf("apb: access to %h took %0d wait states, expected none", addr, wait_cycles - 1));
    rdata = apb_prdata;
    slverr = apb_pslverr;
    bus.select = 0;
    bus.enable = 0;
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
