// Fetch request buffer cover points

module lvf_cover_request (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] valid_q,
    input logic       redirect,
    input logic       hold,
    input logic       ftq_take,
    input logic       passed
);

  default clocking @(posedge clk);
  endclocking

  // A request waits, the buffer fills, and a waiting request is held by the lookup
  request_wait :
  cover property (rst_n && ftq_take && !passed);
  request_full :
  cover property (rst_n && valid_q[1]);
  request_wait_hold :
  cover property (rst_n && valid_q[0] && hold && !redirect);

  // Waiting requests removed by a redirect
  request_redirect_kill :
  cover property (rst_n && redirect && valid_q[0]);

endmodule
