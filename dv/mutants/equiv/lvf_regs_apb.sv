// Register block behind a legal APB master

module lvf_regs_apb
  import lvf_pkg::*;
  import lvf_perf_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    input  logic                         write,
    input  logic        [APB_ADDR_W-1:0] address,
    input  logic        [          31:0] data,
    input  logic        [           3:0] strobe,
    output logic        [          31:0] apb_prdata,
    output logic                         apb_pready,
    output logic                         apb_pslverr,
    output cfg_enable_t                  cfg,
    input  logic                         init_done,
    input  top_events_t                  top_events,
    input  mem_events_t                  mem_events,
    input  uop_events_t                  uop_events
);

  logic                  access_q;
  logic                  write_q;
  logic [APB_ADDR_W-1:0] address_q;
  logic [          31:0] data_q;
  logic [           3:0] strobe_q;
  logic                  setup;

  // Start a transfer with its setup phase, and hold it through the access phase
  assign setup = start && !access_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_q  <= 1'b0;
      write_q   <= 1'b0;
      address_q <= '0;
      data_q    <= '0;
      strobe_q  <= '0;
    end else begin
      access_q <= setup;
      if (setup) begin
        write_q   <= write;
        address_q <= address;
        data_q    <= data;
        strobe_q  <= strobe;
      end
    end
  end

  lvf_regs u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (setup || access_q),
      .apb_penable(access_q),
      .apb_pwrite (access_q ? write_q : write),
      .apb_paddr  (access_q ? address_q : address),
      .apb_pwdata (access_q ? data_q : data),
      .apb_pstrb  (access_q ? strobe_q : strobe),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .cfg        (cfg),
      .init_done  (init_done),
      .top_events (top_events),
      .mem_events (mem_events),
      .uop_events (uop_events)
  );

endmodule
