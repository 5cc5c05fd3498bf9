// Random touches and reference for one pseudo-LRU tree

module lvf_plru_harness #(
    parameter int unsigned WAYS = 4,
    parameter int unsigned OPERATIONS = 3000
) (
    input  logic clk,
    output logic done
);

  import "DPI-C" function int lvf_plru_ref_victim(
    input int     ways,
    input longint state
  );
  import "DPI-C" function longint lvf_plru_ref_next(
    input int     ways,
    input longint state,
    input int     touch_valid,
    input int     way
  );

  localparam int unsigned StateWidth = 2 ** $clog2(WAYS) - 1;
  localparam int unsigned WayWidth = $clog2(WAYS);
  localparam int unsigned Leaves = 2 ** $clog2(WAYS);

  logic [StateWidth-1:0] state;
  logic                  touch_valid;
  logic [  WayWidth-1:0] touch_way;
  logic [StateWidth-1:0] next_state;
  logic [  WayWidth-1:0] victim;

  lvf_plru #(
      .WAYS(WAYS)
  ) u_dut (
      .state      (state),
      .touch_valid(touch_valid),
      .touch_way  (touch_way),
      .next_state (next_state),
      .victim     (victim)
  );

  int unsigned errors;

  // Report a mismatch
  task automatic mismatch(input string what);
    errors++;
    if (errors <= 5) begin
      $error("plru ways %0d: %s", WAYS, what);
    end
  endtask

  // Apply one input set and compare both outputs with the reference
  task automatic check(input logic [StateWidth-1:0] present, input bit valid,
                       input logic [WayWidth-1:0] way);
    longint expected_next;
    int     expected_victim;
    state       = present;
    touch_valid = valid;
    touch_way   = way;
    #1;
    expected_victim = lvf_plru_ref_victim(WAYS, longint'(present));
    expected_next   = lvf_plru_ref_next(WAYS, longint'(present), int'(valid), int'(way));
    if (victim !== WayWidth'(expected_victim)) begin
      mismatch($sformatf("state %h: victim %0d, expected %0d", present, victim, expected_victim));
    end
    if (int'(victim) >= WAYS) begin
      mismatch($sformatf("state %h: victim %0d is past the last way", present, victim));
    end
    if (next_state !== StateWidth'(expected_next)) begin
      mismatch($sformatf(
               "state %h touch %b way %0d: next %h, expected %h",
               present,
               valid,
               way,
               next_state,
               StateWidth'(expected_next)
               ));
    end
  endtask

  // Draw a state of random bits
  function automatic logic [StateWidth-1:0] random_state();
    return StateWidth'({$urandom, $urandom});
  endfunction

  initial begin
    logic [StateWidth-1:0] present;
    bit   [      WAYS-1:0] chosen;
    done   = 1'b0;
    errors = 0;
    @(posedge clk);

    // Random states and touches
    for (int unsigned i = 0; i < OPERATIONS; i++) begin
      check(random_state(), $urandom_range(3) != 0, WayWidth'($urandom_range(WAYS - 1)));
    end

    // Each touch moves the victim off the touched way
    present = '0;
    for (int unsigned i = 0; i < OPERATIONS; i++) begin
      logic [WayWidth-1:0] way;
      way = WayWidth'($urandom_range(WAYS - 1));
      check(present, 1'b1, way);
      present = next_state;
      check(present, 1'b0, '0);
      if (victim === way) begin
        mismatch($sformatf("victim %0d right after its touch", way));
      end
    end

    // Replacing the victim each time reaches every way within the padded size
    present = '0;
    chosen  = '0;
    for (int unsigned i = 0; i < Leaves; i++) begin
      check(present, 1'b0, '0);
      chosen[victim] = 1'b1;
      check(present, 1'b1, victim);
      present = next_state;
    end
    if (!(&chosen)) begin
      mismatch($sformatf("ways never chosen in %0d replacements: %b", Leaves, ~chosen));
    end

    $display("plru ways %0d: %0d errors", WAYS, errors);
    done = 1'b1;
  end

endmodule
