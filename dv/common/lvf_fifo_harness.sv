// Random traffic and reference for one FIFO

module lvf_fifo_harness #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned OPERATIONS = 5000
) (
    input  logic clk,
    output logic done
);

  typedef struct packed {
    logic             tag;
    logic [WIDTH-1:0] payload;
  } entry_t;

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  logic                    rst_n;
  logic                    push;
  entry_t                  push_data;
  logic                    full;
  logic                    pop;
  entry_t                  pop_data;
  logic                    empty;
  logic   [CountWidth-1:0] count;

  lvf_fifo #(
      .T    (entry_t),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .count    (count)
  );

  entry_t      reference   [$];
  int unsigned errors;
  int unsigned pushes;
  int unsigned pops;
  int unsigned full_pushes;

  // Draw an entry
  function automatic entry_t random_entry();
    entry_t entry;
    entry.tag = 1'($urandom);
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      entry.payload = (entry.payload << 32) | WIDTH'($urandom);
    end
    return entry;
  endfunction

  // Report a mismatch
  task automatic mismatch(input string what);
    errors++;
    if (errors <= 5) begin
      $error("fifo depth %0d: %s", DEPTH, what);
    end
  endtask

  // Check the flags and the head against the reference
  task automatic check_outputs();
    if (count !== CountWidth'(reference.size())) begin
      mismatch($sformatf("count %0d, expected %0d", count, reference.size()));
    end
    if (empty !== (reference.size() == 0)) begin
      mismatch($sformatf("empty %b with %0d entries", empty, reference.size()));
    end
    if (full !== (reference.size() == DEPTH)) begin
      mismatch($sformatf("full %b with %0d entries", full, reference.size()));
    end
    if (reference.size() != 0 && pop_data !== reference[0]) begin
      mismatch($sformatf("head %h, expected %h", pop_data, reference[0]));
    end
  endtask

  // Run one cycle with legal push and pop requests
  task automatic cycle(input int unsigned push_percent, input int unsigned pop_percent);
    bit want_push;
    bit want_pop;
    want_pop  = reference.size() != 0 && $urandom_range(99) < pop_percent;
    want_push = $urandom_range(99) < push_percent && (reference.size() < DEPTH || want_pop);
    push      <= want_push;
    pop       <= want_pop;
    push_data <= want_push ? random_entry() : entry_t'('x);
    #1;
    check_outputs();
    @(posedge clk);
    if (want_pop) begin
      void'(reference.pop_front());
      pops++;
    end
    if (want_push) begin
      reference.push_back(push_data);
      pushes++;
      if (want_pop && reference.size() == DEPTH) begin
        full_pushes++;
      end
    end
  endtask

  // Hold reset for some cycles, the requests may be anything meanwhile
  task automatic reset(input int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) begin
      push      <= 1'($urandom);
      pop       <= 1'($urandom);
      push_data <= random_entry();
      @(posedge clk);
    end
    rst_n <= 1'b1;
    push  <= 1'b0;
    pop   <= 1'b0;
    reference.delete();
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    pushes = 0;
    pops = 0;
    full_pushes = 0;
    reset(3);

    // Push as the first request after reset
    cycle(100, 0);

    // Fill, drain, then mix at several loads
    repeat (DEPTH + 2) cycle(100, 0);
    repeat (DEPTH + 2) cycle(100, 100);
    repeat (DEPTH + 2) cycle(0, 100);
    for (int unsigned i = 0; i < OPERATIONS; i++) begin
      cycle((i / 500) % 2 == 0 ? 70 : 30, (i / 250) % 3 == 0 ? 30 : 60);

      // Reset in mid-traffic now and then
      if (i % 1700 == 1699) begin
        reset(1 + $urandom_range(2));
      end
    end
    push <= 1'b0;
    pop  <= 1'b0;
    #1;
    check_outputs();

    $display("fifo depth %0d: %0d pushes, %0d pops, %0d pushes while full, %0d errors", DEPTH,
             pushes, pops, full_pushes, errors);
    done = 1'b1;
  end

endmodule
