// Two-port RAM wrapper

module lvf_sram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     ren,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata,
    input  logic                     wen,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic [        WIDTH-1:0] wmask
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);

  // Arrays up to this size are built of flops
  localparam int unsigned FlopMaxBits = 4096;

  // fakeregfile shapes
  localparam int unsigned Shapes = 3;
  localparam int unsigned ShapeDepth[Shapes] = '{128, 64, 32};
  localparam int unsigned ShapeWidth[Shapes] = '{64, 64, 46};

  // Pick the shape with the fewest macro bits, then the fewest macros
  function automatic int unsigned pick_shape();
    int unsigned best;
    int unsigned best_bits;
    int unsigned best_count;
    best = 0;
    best_bits = '1;
    best_count = '1;
    for (int unsigned shape = 0; shape < Shapes; shape++) begin
      int unsigned rows;
      int unsigned columns;
      int unsigned count;
      int unsigned bits;
      rows = (DEPTH + ShapeDepth[shape] - 1) / ShapeDepth[shape];
      columns = (WIDTH + ShapeWidth[shape] - 1) / ShapeWidth[shape];
      count = rows * columns;
      bits = count * ShapeDepth[shape] * ShapeWidth[shape];
      if (bits < best_bits || (bits == best_bits && count < best_count)) begin
        best = shape;
        best_bits = bits;
        best_count = count;
      end
    end
    return best;
  endfunction

  localparam int unsigned Shape = pick_shape();
  localparam int unsigned MacroDepth = ShapeDepth[Shape];
  localparam int unsigned MacroWidth = ShapeWidth[Shape];
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam bit UseFlops = (DEPTH * WIDTH <= FlopMaxBits);

  if (DEPTH < 2) begin : gen_depth_check
    $error("lvf_sram_1r1w: DEPTH must be at least 2");
  end

  if (UseFlops) begin : gen_flops

    logic [WIDTH-1:0] mem[DEPTH];

    // Read before write, so a read of the written word returns the old data
    always_ff @(posedge clk) begin
      if (ren) begin
        rdata <= mem[raddr];
      end
      if (wen) begin
        mem[waddr] <= (mem[waddr] & ~wmask) | (wdata & wmask);
      end
    end

  end else begin : gen_macros

    logic [MacroAddrWidth-1:0] macro_raddr;
    logic [MacroAddrWidth-1:0] macro_waddr;
    logic [Columns*MacroWidth-1:0] wdata_padded;
    logic [Columns*MacroWidth-1:0] wmask_padded;
    logic [Columns*MacroWidth-1:0] rdata_rows[Rows];
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row_q;

    // Split the addresses into row and macro address
    if (Rows > 1) begin : gen_row_select
      assign read_row  = RowWidth'(raddr >> MacroAddrWidth);
      assign write_row = RowWidth'(waddr >> MacroAddrWidth);
    end else begin : gen_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    if (AddrWidth >= MacroAddrWidth) begin : gen_addr_cut
      assign macro_raddr = raddr[MacroAddrWidth-1:0];
      assign macro_waddr = waddr[MacroAddrWidth-1:0];
    end else begin : gen_addr_pad
      assign macro_raddr = MacroAddrWidth'(raddr);
      assign macro_waddr = MacroAddrWidth'(waddr);
    end

    assign wdata_padded = (Columns * MacroWidth)'(wdata);
    assign wmask_padded = (Columns * MacroWidth)'(wmask);

    // Place the macros
    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic row_read_enable;
      logic row_write_enable;
      assign row_read_enable  = ren && (read_row == RowWidth'(r));
      assign row_write_enable = wen && (write_row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : gen_column
        if (Shape == 0) begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read_enable),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_rows[r][c*MacroWidth+:MacroWidth]),
              .wen_in   (row_write_enable),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_padded[c*MacroWidth+:MacroWidth]),
              .wmask_in (wmask_padded[c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 1) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read_enable),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_rows[r][c*MacroWidth+:MacroWidth]),
              .wen_in   (row_write_enable),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_padded[c*MacroWidth+:MacroWidth]),
              .wmask_in (wmask_padded[c*MacroWidth+:MacroWidth])
          );
        end else begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read_enable),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_rows[r][c*MacroWidth+:MacroWidth]),
              .wen_in   (row_write_enable),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_padded[c*MacroWidth+:MacroWidth]),
              .wmask_in (wmask_padded[c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Remember the row of the last read for the output mux
    if (Rows > 1) begin : gen_read_row
      always_ff @(posedge clk) begin
        if (ren) begin
          read_row_q <= read_row;
        end
      end
    end else begin : gen_no_read_row
      assign read_row_q = '0;
    end

    logic [Columns*MacroWidth-1:0] rdata_padded;
    assign rdata_padded = rdata_rows[read_row_q];
    assign rdata = rdata_padded[WIDTH-1:0];

    if (Columns * MacroWidth > WIDTH) begin : gen_unused_pad
      logic unused_rdata_pad;
      assign unused_rdata_pad = ^rdata_padded[Columns*MacroWidth-1:WIDTH];
    end

  end

endmodule
