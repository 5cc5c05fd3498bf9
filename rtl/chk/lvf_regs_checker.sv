// Register block checker

module lvf_regs_checker
  import lvf_pkg::*;
  import lvf_perf_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            apb_psel,
    input logic                            apb_penable,
    input logic                            apb_pwrite,
    input logic        [   APB_ADDR_W-1:0] apb_paddr,
    input logic        [             31:0] apb_pwdata,
    input logic        [              3:0] apb_pstrb,
    input logic        [             31:0] apb_prdata,
    input logic                            apb_pready,
    input logic                            apb_pslverr,
    input cfg_enable_t                     cfg,
    input logic                            freeze,
    input logic        [             31:0] parity_errors,
    input logic        [              1:0] parity_events,
    input perf_count_t [PERF_COUNTERS-1:0] count,
    input logic        [              2:0] sel,
    input logic                            read_only,
    input logic        [              2:0] sel_q,
    input logic                            read_only_q,
    input perf_index_t                     counter_index_q,
    input logic                            counter_high_q,
    input logic        [             31:0] write_data_q,
    input logic        [              3:0] write_strobe_q,
    input logic                            counter_write_q
);

  localparam logic [APB_ADDR_W-1:0] PERF_CTRL_ADDR = 12'h014;
  localparam int unsigned COUNTER_BASE = 'h100;
  localparam int unsigned COUNTER_END = COUNTER_BASE + 8 * PERF_COUNTERS;

  logic setup;
  logic access;

  assign setup  = apb_psel && !apb_penable;
  assign access = apb_psel && apb_penable;

  // Master side
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel)
  else $error("PENABLE without PSEL");

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> $past(
      setup
  ) || $past(
      access && !apb_pready
  ))
  else $error("access phase without a setup phase");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access)
  else $error("setup phase not followed by an access phase");

  a_stable_request :
  assert property (@(posedge clk) disable iff (!rst_n) setup || (access && !apb_pready) |=> $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  ))
  else $error("address, direction or data changed during the access");

  // Slave side
  a_no_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> apb_pready)
  else $error("wait state inserted");

  a_not_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready)
  else $error("PREADY high in reset");

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> access)
  else $error("PSLVERR outside an access phase");

  a_read_data_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(access && !apb_pwrite) |-> apb_prdata == '0)
  else $error("PRDATA driven outside a read");

  // The request registered in the setup phase still matches the bus
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> (sel_q == sel) &&
      (read_only_q == read_only) && ({counter_index_q, counter_high_q} == apb_paddr[7:2]) &&
      (write_data_q == apb_pwdata) && (write_strobe_q == apb_pstrb))
  else $error("registered request differs from the bus in the access phase");

  a_enables_after_reset :
  assert property (@(posedge clk) !rst_n |=> cfg == '1)
  else $error("enables not set by reset");

  // Decode the counter window on its own
  logic        counter_access;
  logic        counter_high;
  perf_index_t counter_index;
  int unsigned address;

  assign address = int'(apb_paddr);
  assign counter_access = access && (address >= COUNTER_BASE) && (address < COUNTER_END) &&
      (apb_paddr[1:0] == '0);
  assign counter_high = apb_paddr[2];
  assign counter_index = perf_index_t'((address - COUNTER_BASE) / 8);

  // Model the high-word buffer
  logic               model_valid;
  perf_index_t        model_index;
  logic        [31:0] model_high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_valid <= 1'b0;
      model_index <= '0;
      model_high  <= '0;
    end else if (counter_access && !apb_pwrite && !counter_high) begin
      model_valid <= 1'b1;
      model_index <= counter_index;
      model_high  <= count[counter_index][63:32];
    end
  end

  // Counter reads and writes
  a_counter_low_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      counter_access && !apb_pwrite && !counter_high |->
      apb_prdata == count[counter_index][31:0] && !apb_pslverr)
  else $error("counter low word read wrong");

  a_counter_high_buffered :
  assert property (@(posedge clk) disable iff (!rst_n)
      counter_access && !apb_pwrite && counter_high && model_valid &&
      (model_index == counter_index) |-> apb_prdata == model_high && !apb_pslverr)
  else $error("counter high word does not match the low word read before it");

  a_counter_high_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      counter_access && !apb_pwrite && counter_high &&
      !(model_valid && (model_index == counter_index)) |->
      apb_prdata == count[counter_index][63:32] && !apb_pslverr)
  else $error("counter high word read without a buffered half is wrong");

  a_counter_write_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      counter_write_q == (counter_access && apb_pwrite))
  else $error("counter write pulse does not match the access phase of a counter write");

  a_counter_write_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) counter_access && apb_pwrite |-> !apb_pslverr)
  else $error("counter write answered with PSLVERR");

  // PERF_CTRL
  logic perf_ctrl_write;

  assign perf_ctrl_write = access && apb_pwrite && (apb_paddr == PERF_CTRL_ADDR) && apb_pstrb[0];

  a_freeze_after_reset :
  assert property (@(posedge clk) !rst_n |=> !freeze)
  else $error("FREEZE set after reset");

  a_freeze_written :
  assert property (@(posedge clk) disable iff (!rst_n) perf_ctrl_write |=> freeze == $past(
      apb_pwdata[0]
  ))
  else $error("FREEZE does not follow its write");

  a_freeze_held :
  assert property (@(posedge clk) disable iff (!rst_n) !perf_ctrl_write |=> $stable(freeze))
  else $error("FREEZE changed without a write");

  a_perf_ctrl_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !apb_pwrite && (apb_paddr == PERF_CTRL_ADDR) |->
      apb_prdata == {31'b0, freeze} && !apb_pslverr)
  else $error("PERF_CTRL reads wrong");

  // PARITY_ERRORS adds both caches' events and saturates
  logic [32:0] parity_sum;
  logic [31:0] parity_expected;

  assign parity_sum = 33'(parity_errors) + 33'(parity_events);
  assign parity_expected = parity_sum[32] ? '1 : parity_sum[31:0];

  a_parity_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> parity_errors == $past(
      parity_expected
  ))
  else $error("PARITY_ERRORS did not add the parity events");

endmodule
