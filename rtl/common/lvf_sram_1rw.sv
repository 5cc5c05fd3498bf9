// Single-port RAM wrapper

module lvf_sram_1rw #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);

  // Arrays up to this size are built of flops
  localparam int unsigned FlopMaxBits = 4096;

  // fakeram7 shapes
  localparam int unsigned Shapes = 9;
  localparam int unsigned ShapeDepth[Shapes] = '{256, 64, 2048, 256, 256, 128, 64, 64, 64};
  localparam int unsigned ShapeWidth[Shapes] = '{256, 256, 39, 32, 34, 64, 21, 25, 28};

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
    $error("lvf_sram_1rw: DEPTH must be at least 2");
  end

  if (UseFlops) begin : gen_flops

    logic [WIDTH-1:0] mem[DEPTH];

    // Write or read one word, the output holds between reads
    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end else if (en) begin
        rdata <= mem[addr];
      end
    end

  end else begin : gen_macros

    logic [MacroAddrWidth-1:0] macro_addr;
    logic [Columns*MacroWidth-1:0] wdata_padded;
    logic [Columns*MacroWidth-1:0] rdata_rows[Rows];
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] read_row_q;

    // Split the address into row and macro address
    if (Rows > 1) begin : gen_row_select
      assign row = RowWidth'(addr >> MacroAddrWidth);
    end else begin : gen_one_row
      assign row = '0;
    end

    if (AddrWidth >= MacroAddrWidth) begin : gen_addr_cut
      assign macro_addr = addr[MacroAddrWidth-1:0];
    end else begin : gen_addr_pad
      assign macro_addr = MacroAddrWidth'(addr);
    end

    assign wdata_padded = (Columns * MacroWidth)'(wdata);

    // Place the macros
    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic row_enable;
      assign row_enable = en && (row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : gen_column
        if (Shape == 0) begin : gen_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 1) begin : gen_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 2) begin : gen_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 3) begin : gen_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 4) begin : gen_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 5) begin : gen_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 6) begin : gen_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 7) begin : gen_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_rows[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : gen_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_rows[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Remember the row of the last read for the output mux
    if (Rows > 1) begin : gen_read_row
      always_ff @(posedge clk) begin
        if (en && !we) begin
          read_row_q <= row;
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
