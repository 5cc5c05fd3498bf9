// Random traffic and reference for one single-port RAM

module lvf_sram_1rw_harness #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned OPERATIONS = 4000
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);

  logic                 en;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [    WIDTH-1:0] wdata;
  logic [    WIDTH-1:0] rdata;

  lvf_sram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic        [WIDTH-1:0] reference    [DEPTH];
  logic        [WIDTH-1:0] expected;
  bit                      expect_valid;
  int unsigned             errors;
  int unsigned             reads;

  // Draw a word of random bits
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Draw an address, mostly from a few hot words to make the reads hit writes
  function automatic logic [AddrWidth-1:0] random_addr();
    if ($urandom_range(3) == 0) begin
      return AddrWidth'($urandom_range(3));
    end
    return AddrWidth'($urandom_range(DEPTH - 1));
  endfunction

  // Compare the held read data every cycle
  always @(negedge clk) begin
    if (expect_valid && rdata !== expected) begin
      errors++;
      if (errors <= 5) begin
        $error("sram_1rw %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end
  end

  // Apply one access at the rising edge
  task automatic access (input bit enable, input bit write, input logic [AddrWidth-1:0] address,
                         input logic [WIDTH-1:0] data);
    en    <= enable;
    we    <= write;
    addr  <= address;
    wdata <= data;
    @(posedge clk);
    if (enable && write) begin
      reference[address] = data;
    end else if (enable) begin
      expected = reference[address];
      expect_valid = 1'b1;
    end
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    reads = 0;
    expect_valid = 1'b0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      reference[i] = 'x;
    end
    access (1'b0, 1'b0, '0, '0);

    // Read words never written, which must be unknown
    for (int unsigned i = 0; i < 4; i++) begin
      access (1'b1, 1'b0, random_addr(), '0);
    end

    // Write every word, then read every word back
    for (int unsigned i = 0; i < DEPTH; i++) begin
      access (1'b1, 1'b1, AddrWidth'(i), random_word());
    end
    for (int unsigned i = 0; i < DEPTH; i++) begin
      access (1'b1, 1'b0, AddrWidth'(i), random_word());
    end

    // Mix reads, writes and idle cycles
    for (int unsigned i = 0; i < OPERATIONS; i++) begin
      access ($urandom_range(3) != 0, $urandom_range(1) == 1, random_addr(), random_word());
    end
    access (1'b0, 1'b0, '0, '0);
    access (1'b0, 1'b0, '0, '0);

    $display("sram_1rw %0dx%0d (%0s, %0dx%0d macros of %0dx%0d): %0d operations, %0d errors",
             DEPTH, WIDTH, u_dut.UseFlops ? "flops" : "macros", u_dut.Rows, u_dut.Columns,
             u_dut.MacroDepth, u_dut.MacroWidth, OPERATIONS, errors);
    done = 1'b1;
  end

endmodule
