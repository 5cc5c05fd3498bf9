// Register block checker

module lvf_regs_checker
  import lvf_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         apb_psel,
    input logic                         apb_penable,
    input logic                         apb_pwrite,
    input logic        [APB_ADDR_W-1:0] apb_paddr,
    input logic        [          31:0] apb_pwdata,
    input logic        [           3:0] apb_pstrb,
    input logic        [          31:0] apb_prdata,
    input logic                         apb_pready,
    input logic                         apb_pslverr,
    input cfg_enable_t                  cfg
);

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

  a_enables_after_reset :
  assert property (@(posedge clk) !rst_n |=> cfg == '1)
  else $error("enables not set by reset");

endmodule
