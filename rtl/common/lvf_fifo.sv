// Flop FIFO

module lvf_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push,
    input  T                           push_data,
    output logic                       full,
    input  logic                       pop,
    output T                           pop_data,
    output logic                       empty,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CountWidth = $clog2(DEPTH + 1);
  localparam logic [PtrWidth-1:0] LastEntry = PtrWidth'(DEPTH - 1);

  T                      entries       [DEPTH];
  logic [  PtrWidth-1:0] head_q;
  logic [  PtrWidth-1:0] tail_q;
  logic [CountWidth-1:0] count_q;
  logic                  push_accepted;
  logic                  pop_accepted;

  assign full = (count_q == CountWidth'(DEPTH));
  assign empty = (count_q == '0);
  assign count = count_q;

  // Accept a push into a full FIFO only when a pop frees an entry
  assign push_accepted = push && (!full || pop);
  assign pop_accepted = pop && !empty;

  assign pop_data = entries[head_q];

  // Advance the pointers and the count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_accepted) begin
        tail_q <= (tail_q == LastEntry) ? '0 : tail_q + 1'b1;
      end
      if (pop_accepted) begin
        head_q <= (head_q == LastEntry) ? '0 : head_q + 1'b1;
      end
      if (push_accepted && !pop_accepted) begin
        count_q <= count_q + 1'b1;
      end else if (pop_accepted && !push_accepted) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Write the entry
  always_ff @(posedge clk) begin
    if (push_accepted) begin
      entries[tail_q] <= push_data;
    end
  end

endmodule
