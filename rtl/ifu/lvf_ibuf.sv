// Instruction buffer and delivery register

module lvf_ibuf
  import lvf_pkg::*;
(
    input  logic                                                     clk,
    input  logic                                                     rst_n,
           lvf_ifu_ibuf_if.ibuf                                      ifu,
    // Only a back-end flush reaches the buffer
    /* verilator lint_off UNUSEDSIGNAL */
    input  lvf_pkg::fetch_flush_t                                    flush,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  [                      63:0]       redirect_target,
    output logic                  [lvf_pkg::DELIVER_LANES-1:0]       dlv_valid,
    input  logic                                                     dlv_ready,
    output lvf_pkg::fe_op_t       [lvf_pkg::DELIVER_LANES-1:0]       dlv_op,
    output logic                  [lvf_pkg::DELIVER_LANES-1:0][63:0] dlv_pc
);

  // The entries form BANKS columns of ROWS rows, and entry e sits in bank e % BANKS,
  // so one cycle writes up to BANKS ops into distinct banks
  localparam int unsigned BANKS = IFU_OPS_MAX;
  localparam int unsigned ROWS = IBUF_ENTRIES / BANKS;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned COUNT_W = $clog2(IBUF_ENTRIES + 1);
  localparam int unsigned AVAIL_W = COUNT_W + 1;
  localparam int unsigned OUT_W = $clog2(DELIVER_LANES + 1);
  localparam int unsigned READY_LIMIT = IBUF_ENTRIES - IFU_OPS_MAX;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;

  function automatic row_t row_inc(row_t row);
    return (row == row_t'(ROWS - 1)) ? '0 : row + row_t'(1);
  endfunction

  // Registers
  fe_op_t                     entries     [ROWS][BANKS];
  bank_t                      wr_bank;
  row_t                       wr_row;
  bank_t                      rd_bank;
  row_t                       rd_row;
  logic   [      COUNT_W-1:0] count;
  logic   [             63:0] redirect_pc;
  logic   [DELIVER_LANES-1:0] dlv_valid_q;

  logic                       flush_now;

  assign flush_now = flush.valid && flush.backend;

  // Take the lanes of the mask, which run from lane 0. Every lane is written, because the
  // sixteen entries from the write pointer are free whenever the buffer is ready, and the
  // mask only moves the pointer. The mask comes late from the check stage, so it is turned
  // into a one-hot count that selects among values prepared from registers.
  logic                 push;
  logic [IFU_OPS_MAX:0] push_hot;

  assign push = ifu.enq_valid && ifu.enq_ready && !flush_now;

  always_comb begin
    push_hot[0] = !push || !ifu.enq_mask[0];
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      push_hot[i+1] = push && ifu.enq_mask[i] &&
          (i == IFU_OPS_MAX - 1 || !ifu.enq_mask[(i+1)%IFU_OPS_MAX]);
    end
  end

  // Rotate the lanes so lane 0 lands in the bank of the write pointer
  fe_op_t [BANKS-1:0] in_op;
  row_t   [BANKS-1:0] in_row;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      in_op[b]  = ifu.enq_ops[bank_t'(b)-wr_bank];
      in_row[b] = (bank_t'(b) >= wr_bank) ? wr_row : row_inc(wr_row);
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        if (push && in_row[b] == row_t'(r)) begin
          entries[r][b] <= in_op[b];
        end
      end
    end
  end

  // Read the oldest ops, passing the incoming ones through where the stored ones end
  logic               out_free;
  fe_op_t [BANKS-1:0] bank_op;

  assign out_free = !dlv_valid_q[0] || (dlv_ready && !ifu.dlv_hold);

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_t  distance;
      row_t   row;
      fe_op_t stored;
      distance = bank_t'(b) - rd_bank;
      row      = (bank_t'(b) >= rd_bank) ? rd_row : row_inc(rd_row);
      stored   = entries[0][b];
      for (int r = 1; r < ROWS; r++) begin
        if (row == row_t'(r)) begin
          stored = entries[r][b];
        end
      end
      bank_op[b] = (COUNT_W'(distance) < count) ? stored : in_op[b];
    end
  end

  // Pointers and occupancy, one candidate for every push count
  typedef struct packed {
    row_t  row;
    bank_t bank;
  } position_t;

  function automatic position_t advance(position_t from, logic [BANK_W:0] step);
    logic      [BANK_W:0] sum;
    position_t            to;
    sum     = {1'b0, from.bank} + step;
    to.bank = sum[BANK_W-1:0];
    to.row  = sum[BANK_W] ? row_inc(from.row) : from.row;
    return to;
  endfunction

  position_t [IFU_OPS_MAX:0]                    wr_step;
  position_t [ 2**OUT_W-1:0]                    rd_step;
  position_t [IFU_OPS_MAX:0]                    rd_cand;
  logic      [IFU_OPS_MAX:0][      COUNT_W-1:0] count_cand;
  logic      [IFU_OPS_MAX:0][DELIVER_LANES-1:0] valid_cand;

  always_comb begin
    for (int k = 0; k <= IFU_OPS_MAX; k++) begin
      wr_step[k] = advance('{row: wr_row, bank: wr_bank}, (BANK_W + 1)'(k));
    end
    for (int k = 0; k < 2 ** OUT_W; k++) begin
      rd_step[k] = advance('{row: rd_row, bank: rd_bank}, (BANK_W + 1)'(k));
    end
    for (int n = 0; n <= IFU_OPS_MAX; n++) begin
      logic [AVAIL_W-1:0] avail;
      logic [  OUT_W-1:0] take;
      avail = AVAIL_W'(count) + AVAIL_W'(n);
      if (!out_free) begin
        take = '0;
      end else if (avail >= AVAIL_W'(DELIVER_LANES)) begin
        take = OUT_W'(DELIVER_LANES);
      end else begin
        take = OUT_W'(avail);
      end
      rd_cand[n]    = rd_step[take];
      count_cand[n] = COUNT_W'(avail - AVAIL_W'(take));
      for (int j = 0; j < DELIVER_LANES; j++) begin
        valid_cand[n][j] = AVAIL_W'(j) < avail;
      end
    end
  end

  position_t                     wr_next;
  position_t                     rd_next;
  logic      [      COUNT_W-1:0] count_next;
  logic      [DELIVER_LANES-1:0] valid_next;

  always_comb begin
    wr_next    = '0;
    rd_next    = '0;
    count_next = '0;
    valid_next = '0;
    for (int n = 0; n <= IFU_OPS_MAX; n++) begin
      if (push_hot[n]) begin
        wr_next    = wr_next | wr_step[n];
        rd_next    = rd_next | rd_cand[n];
        count_next = count_next | count_cand[n];
        valid_next = valid_next | valid_cand[n];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush_now) begin
      wr_bank <= '0;
      wr_row  <= '0;
      rd_bank <= '0;
      rd_row  <= '0;
      count   <= '0;
    end else begin
      wr_bank <= wr_next.bank;
      wr_row  <= wr_next.row;
      rd_bank <= rd_next.bank;
      rd_row  <= rd_next.row;
      count   <= count_next;
    end
  end

  // Delivery register
  always_ff @(posedge clk) begin
    if (!rst_n || flush_now) begin
      dlv_valid_q <= '0;
    end else if (out_free) begin
      dlv_valid_q <= valid_next;
    end
  end

  // Keep an early released op off the port until its block completes
  assign dlv_valid = ifu.dlv_hold ? '0 : dlv_valid_q;

  fe_op_t [DELIVER_LANES-1:0] out_op;

  always_comb begin
    for (int j = 0; j < DELIVER_LANES; j++) begin
      out_op[j] = bank_op[rd_bank+bank_t'(j)];
    end
  end

  always_ff @(posedge clk) begin
    if (out_free) begin
      for (int j = 0; j < DELIVER_LANES; j++) begin
        dlv_op[j] <= out_op[j];
        dlv_pc[j] <= out_op[j].pc_from_redirect ? redirect_pc : pc_to_port(out_op[j].pc);
      end
    end
  end

  // The PC of a faulting redirect target keeps every bit of the port
  always_ff @(posedge clk) begin
    if (flush_now) begin
      redirect_pc <= redirect_target;
    end
  end

  assign ifu.enq_ready = rst_n && count <= COUNT_W'(READY_LIMIT);
  assign ifu.empty     = rst_n && count == '0 && !dlv_valid_q[0];

endmodule
