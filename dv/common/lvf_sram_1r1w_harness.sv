// Random traffic and reference for one two-port RAM

module lvf_sram_1r1w_harness #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned OPERATIONS = 4000
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);

  logic                 ren;
  logic [AddrWidth-1:0] raddr;
  logic [    WIDTH-1:0] rdata;
  logic                 wen;
  logic [AddrWidth-1:0] waddr;
  logic [    WIDTH-1:0] wdata;
  logic [    WIDTH-1:0] wmask;

  lvf_sram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .ren  (ren),
      .raddr(raddr),
      .rdata(rdata),
      .wen  (wen),
      .waddr(waddr),
      .wdata(wdata),
      .wmask(wmask)
  );

  logic        [WIDTH-1:0] reference    [DEPTH];
  logic        [WIDTH-1:0] expected;
  bit                      expect_valid;
  int unsigned             errors;

  // Draw a word of random bits
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Draw an address, mostly from a few hot words to make reads meet writes
  function automatic logic [AddrWidth-1:0] random_addr();
    if ($urandom_range(2) == 0) begin
      return AddrWidth'($urandom_range(3));
    end
    return AddrWidth'($urandom_range(DEPTH - 1));
  endfunction

  // Draw a mask: all ones, all zeros or random
  function automatic logic [WIDTH-1:0] random_mask();
    case ($urandom_range(
        3
    ))
      0: return '1;
      1: return '0;
      default: return random_word();
    endcase
  endfunction

  // Compare the held read data every cycle
  always @(negedge clk) begin
    if (expect_valid && rdata !== expected) begin
      errors++;
      if (errors <= 5) begin
        $error("sram_1r1w %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
    end
  end

  // Apply one read and one write at the rising edge, the read sees old data
  task automatic access (input bit read, input logic [AddrWidth-1:0] read_address, input bit write,
                         input logic [AddrWidth-1:0] write_address, input logic [WIDTH-1:0] data,
                         input logic [WIDTH-1:0] mask);
    ren   <= read;
    raddr <= read_address;
    wen   <= write;
    waddr <= write_address;
    wdata <= data;
    wmask <= mask;
    @(posedge clk);
    if (read) begin
      expected = reference[read_address];
      expect_valid = 1'b1;
    end
    if (write) begin
      for (int unsigned b = 0; b < WIDTH; b++) begin
        if (mask[b]) begin
          reference[write_address][b] = data[b];
        end
      end
    end
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    expect_valid = 1'b0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      reference[i] = 'x;
    end
    access (1'b0, '0, 1'b0, '0, '0, '0);

    // Read words never written, which must be unknown
    for (int unsigned i = 0; i < 4; i++) begin
      access (1'b1, random_addr(), 1'b0, '0, '0, '0);
    end

    // Write every word whole, then read every word back while writing halves
    for (int unsigned i = 0; i < DEPTH; i++) begin
      access (1'b0, '0, 1'b1, AddrWidth'(i), random_word(), '1);
    end
    for (int unsigned i = 0; i < DEPTH; i++) begin
      access (1'b1, AddrWidth'(i), 1'b1, AddrWidth'(DEPTH - 1 - i), random_word(),
              WIDTH'({WIDTH / 2{1'b1}}));
    end

    // Mix reads and masked writes, with reads of the written word
    for (int unsigned i = 0; i < OPERATIONS; i++) begin
      logic [AddrWidth-1:0] read_address;
      read_address = random_addr();
      access ($urandom_range(3) != 0, read_address, $urandom_range(1) == 1, ($urandom_range(3
              ) == 0) ? read_address : random_addr(), random_word(), random_mask());
    end
    access (1'b0, '0, 1'b0, '0, '0, '0);
    access (1'b0, '0, 1'b0, '0, '0, '0);

    $display("sram_1r1w %0dx%0d (%0s, %0dx%0d macros of %0dx%0d): %0d operations, %0d errors",
             DEPTH, WIDTH, u_dut.UseFlops ? "flops" : "macros", u_dut.Rows, u_dut.Columns,
             u_dut.MacroDepth, u_dut.MacroWidth, OPERATIONS, errors);
    done = 1'b1;
  end

endmodule
