// Micro-op cache

module lvf_uop_cache
  import lvf_pkg::*;
  import lvf_uop_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         enable,
    input be_redirect_t be_redirect,

    // Lookup started in U0, beside the window request
    input  logic     lookup_valid,
    output logic     lookup_ready,
    input  ftq_ptr_t lookup_ptr,
    input  vaddr_t   lookup_vaddr,

    // Kills of the IFU
    input logic     kill_all,
    input logic     kill_valid,
    input ftq_ptr_t kill_ptr,
    input logic     ifu_redirect,

    // Block in U3 and its decision
    output logic                        u3_valid,
    output ftq_ptr_t                    u3_ptr,
    output vaddr_t                      u3_vaddr,
    output logic                        u3_found,
    output logic                        u3_present,
    output logic                        u3_skip,
    output logic                        u3_two_lines,
    output logic      [UOP_COUNT_W-1:0] u3_count0,
    output logic      [UOP_COUNT_W-1:0] u3_count1,
    output uop_line_t [            1:0] u3_lines,
    output logic                        u3_data_bad,
    input  logic                        u3_decide,
    input  logic                        u3_hit,

    // Early report of a lookup that U1 did not find
    output logic     miss_valid,
    output ftq_ptr_t miss_ptr,

    // Fill from F5
    input logic      fill_valid,
    input uop_fill_t fill,

    output uop_events_t events
);

  uop_block_t u3_block;

  assign u3_ptr       = u3_block.ptr;
  assign u3_vaddr     = u3_block.vaddr;
  assign u3_found     = u3_block.found;
  assign u3_present   = u3_block.present;
  assign u3_skip      = u3_block.skip;
  assign u3_two_lines = u3_block.two_lines;
  assign u3_count0    = u3_block.count0;
  assign u3_count1    = u3_block.count1;

  // -------------------------------------------------------------------------
  // Context and invalidation
  // -------------------------------------------------------------------------

  uop_ctx_t ctx_q;
  logic     clear_all_q;
  logic     clear_asid_q;
  asid_t    clear_asid_value_q;
  logic     fill_stop;

  lvf_uop_context u_context (
      .clk             (clk),
      .rst_n           (rst_n),
      .be_redirect     (be_redirect),
      .ctx             (ctx_q),
      .clear_all       (clear_all_q),
      .clear_asid      (clear_asid_q),
      .clear_asid_value(clear_asid_value_q),
      .fill_stop       (fill_stop)
  );

  // -------------------------------------------------------------------------
  // Arrays
  // -------------------------------------------------------------------------

  uop_set_t                                                  tag_read_set;
  uop_tag_t  [             UOP_WAYS-1:0]                     tag_rdata;
  logic      [UOP_WAYS*UOP_TAG_BITS-1:0]                     tag_wdata;
  logic                                                      u1_take;
  uop_line_t [                      1:0]                     data_rdata;

  // Fill write stage, all from flops
  logic                                                      w_valid;
  uop_set_t                                                  w_set;
  logic      [                      1:0]                     w_bank;
  logic      [                      1:0][UOP_BANK_ROW_W-1:0] w_row;
  uop_tag_t                                                  w_tag;
  logic      [UOP_WAYS*UOP_TAG_BITS-1:0]                     w_wmask;
  uop_line_t                                                 w_line;
  logic      [            UOP_LINES-1:0]                     w_line_hot;
  logic      [            UOP_LINES-1:0]                     w_stray_hot;
  logic      [             UOP_SETS-1:0]                     w_set_hot;
  uop_way_t                                                  w_way;
  uop_key_t                                                  w_key;
  logic                                                      w_global;
  asid_t                                                     w_asid;
  logic      [           UOP_PLRU_W-1:0]                     w_plru;

  lvf_sram_1r1w #(
      .DEPTH(UOP_SETS),
      .WIDTH(UOP_WAYS * UOP_TAG_BITS)
  ) u_tags (
      .clk  (clk),
      .ren  (u1_take),
      .raddr(tag_read_set),
      .rdata(tag_rdata),
      .wen  (w_valid),
      .waddr(w_set),
      .wdata(tag_wdata),
      .wmask(w_wmask)
  );

  assign tag_wdata = {UOP_WAYS{w_tag}};

  // Line state in flops
  logic     [  UOP_WAYS-1:0][UOP_SETS-1:0] u1_set_hot;
  logic     [  UOP_WAYS-1:0][UOP_SETS-1:0] u3_set_hot;
  logic     [  UOP_WAYS-1:0][UOP_SETS-1:0] fl_set_hot;
  logic     [  UOP_WAYS-1:0]               way_valid;
  logic     [  UOP_WAYS-1:0]               way_global;
  asid_t    [  UOP_WAYS-1:0]               way_asid;
  logic     [  UOP_WAYS-1:0]               decide_valid;
  logic     [  UOP_WAYS-1:0]               choose_valid;
  uop_key_t [  UOP_WAYS-1:0]               choose_key;
  logic     [UOP_PLRU_W-1:0]               choose_plru;
  logic     [  UOP_SETS-1:0]               touch_set_q;
  logic     [UOP_PLRU_W-1:0]               touch_plru;
  logic     [ UOP_LINES-1:0]               drop_line;
  logic     [  UOP_SETS-1:0]               hit_plru_write;
  logic     [UOP_PLRU_W-1:0]               hit_plru_value;
  logic     [  UOP_SETS-1:0]               fill_plru_write;
  logic     [ UOP_LINES-1:0]               valid_lines;

  lvf_uop_state u_state (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear_all       (clear_all_q),
      .clear_asid      (clear_asid_q),
      .clear_asid_value(clear_asid_value_q),
      .read_set        (u1_set_hot),
      .read_valid      (way_valid),
      .read_global     (way_global),
      .read_asid       (way_asid),
      .decide_set      (u3_set_hot),
      .decide_valid    (decide_valid),
      .choose_set      (fl_set_hot),
      .choose_valid    (choose_valid),
      .choose_key      (choose_key),
      .choose_plru     (choose_plru),
      .touch_set       (touch_set_q),
      .touch_plru      (touch_plru),
      .write_line      (w_line_hot),
      .stray_line      (w_stray_hot),
      .write_global    (w_global),
      .write_asid      (w_asid),
      .write_key       (w_key),
      .drop_line       (drop_line),
      .hit_plru_write  (hit_plru_write),
      .hit_plru_value  (hit_plru_value),
      .fill_plru_write (fill_plru_write),
      .fill_plru_value (w_plru),
      .valid_lines     (valid_lines)
  );

  assign fill_plru_write = w_valid ? w_set_hot : '0;

  // -------------------------------------------------------------------------
  // Lookup pipeline
  // -------------------------------------------------------------------------

  logic                      u1_valid;
  vaddr_t                    u1_vaddr;
  logic       [UOP_WAYS-1:0] u1_written;
  logic                      u2_valid;
  uop_block_t                u2_block;
  logic                      u2_spoiled;
  logic                      u3_valid_q;

  logic                      u1_killed;
  logic                      u2_killed;
  logic                      u3_killed;
  logic                      u1_move;
  logic                      u2_move;
  (* keep *)
  logic                      u2_free;
  logic                      u3_free;
  logic                      u3_leave;

  assign u2_killed = u2_valid && uop_killed(u2_block.ptr, kill_all, kill_valid, kill_ptr);
  assign u3_killed = u3_valid_q && uop_killed(u3_block.ptr, kill_all, kill_valid, kill_ptr);

  // A disabled cache empties its stages, and the cache path serves their blocks. Kills only
  // clear valid bits, so that they stay off the stage enables, except that a back-end flush
  // frees U1 for the lookup of its own fetch.
  assign u3_leave  = u3_valid_q && (u3_decide || u3_killed || !enable);
  assign u3_free   = !u3_valid_q || u3_decide || !enable;
  assign u2_move   = u2_valid && u3_free && enable;
  assign u2_free   = !u2_valid || u2_move || !enable;

  // U0 and U1: tag read and compare
  logic                                expect_skip;
  logic       [1:0][1:0][UOP_WAYS-1:0] match;
  uop_way_t                            way0;
  uop_way_t                            way1;
  logic                                two_lines;
  uop_block_t                          u1_block;

  lvf_uop_lookup u_lookup (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .ctx             (ctx_q),
      .lookup_valid    (lookup_valid),
      .lookup_ready    (lookup_ready),
      .lookup_ptr      (lookup_ptr),
      .lookup_vaddr    (lookup_vaddr),
      .kill_all        (kill_all),
      .kill_valid      (kill_valid),
      .kill_ptr        (kill_ptr),
      .ifu_redirect    (ifu_redirect),
      .clear_all       (clear_all_q),
      .clear_asid      (clear_asid_q),
      .clear_asid_value(clear_asid_value_q),
      .u1_take         (u1_take),
      .tag_read_set    (tag_read_set),
      .tag_rdata       (tag_rdata),
      .u1_set_hot      (u1_set_hot),
      .way_valid       (way_valid),
      .way_global      (way_global),
      .way_asid        (way_asid),
      .w_valid         (w_valid),
      .w_set           (w_set),
      .w_way           (w_way),
      .u2_free         (u2_free),
      .u1_valid        (u1_valid),
      .u1_vaddr        (u1_vaddr),
      .u1_written      (u1_written),
      .u1_killed       (u1_killed),
      .u1_move         (u1_move),
      .u1_block        (u1_block),
      .match           (match),
      .two_lines       (two_lines),
      .way0            (way0),
      .way1            (way1),
      .expect_skip     (expect_skip),
      .miss_valid      (miss_valid),
      .miss_ptr        (miss_ptr)
  );


  // Read both lines as the block moves on, each from its own bank. The reads of both skip forms
  // are formed from the one-hot matches, and the skip choice selects between them last. These
  // selects and U2's free flag are kept as single nets, where the per-slice copies begin.
  logic [UOP_WAYS-1:0]                     line_short;
  (* keep *)
  logic [         1:0][1:0]                form_read;
  (* keep *)
  logic [         1:0][1:0][UOP_WAY_W-2:0] form_row;
  (* keep *)
  logic [         1:0]                     form_found;

  always_comb begin
    for (int w = 0; w < UOP_WAYS; w++) begin
      line_short[w] = tag_rdata[w].line_end < END_W'(BLOCK_PARCELS);
    end
  end

  assign form_found[0] = match[0][0] != '0;
  assign form_found[1] = match[0][1] != '0;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      logic form_two;
      form_two = (match[0][s] & line_short) != '0;
      for (int b = 0; b < 2; b++) begin
        logic [UOP_BANK_WAYS-1:0] first;
        logic [UOP_BANK_WAYS-1:0] second;
        logic [UOP_BANK_WAYS-1:0] pick;
        logic                     second_here;
        first = match[0][s][b*UOP_BANK_WAYS+:UOP_BANK_WAYS];
        second = match[1][s][b*UOP_BANK_WAYS+:UOP_BANK_WAYS];
        second_here = form_two && second != '0;
        pick = second_here ? second : first;
        form_read[s][b] = first != '0 || second_here;
        form_row[s][b] = '0;
        for (int j = 0; j < UOP_BANK_WAYS; j++) begin
          form_row[s][b] |= pick[j] ? (UOP_WAY_W - 1)'(j) : '0;
        end
      end
    end
  end

  // Two data banks by the upper way bit, so that both lines of a block are read at once. Each
  // bank is cut into slices of whole macro columns, and every slice forms its own read address
  // and enable, so that no gate drives the pins of more than one slice.
  logic [1:0][UOP_LINE_BITS-1:0] data_rdata_bits;
  logic [UOP_LINE_BITS-1:0] w_line_bits;

  assign w_line_bits = w_line;

  for (genvar b = 0; b < 2; b++) begin : g_data_bank
    (* dont_touch = "true" *)
    uop_set_t read_set_q;
    (* dont_touch = "true" *)
    logic     bank_skip;
    (* dont_touch = "true" *)
    logic     bank_move;

    always_ff @(posedge clk) begin
      if (u1_take) begin
        read_set_q <= tag_read_set;
      end
    end

    assign bank_skip = expect_skip ? form_found[1] : !form_found[0];
    assign bank_move = u1_valid && u2_free && enable;

    for (genvar c = 0; c < UOP_DATA_SLICES; c++) begin : g_slice
      localparam int unsigned Low = c * UOP_DATA_SLICE_BITS;
      localparam int unsigned Width =
          (UOP_LINE_BITS - Low < UOP_DATA_SLICE_BITS) ? UOP_LINE_BITS - Low : UOP_DATA_SLICE_BITS;

      (* dont_touch = "true" *)
      logic [UOP_BANK_ROW_W-1:0] slice_raddr;
      (* dont_touch = "true" *)
      logic                      slice_ren;
      logic [         Width-1:0] slice_rdata;

      assign slice_raddr = {read_set_q, bank_skip ? form_row[1][b] : form_row[0][b]};
      assign slice_ren   = bank_move && (bank_skip ? form_read[1][b] : form_read[0][b]);

      lvf_sram_1r1w #(
          .DEPTH(UOP_BANK_ROWS),
          .WIDTH(Width)
      ) u_data (
          .clk  (clk),
          .ren  (slice_ren),
          .raddr(slice_raddr),
          .rdata(slice_rdata),
          .wen  (w_bank[b]),
          .waddr(w_row[b]),
          .wdata(w_line_bits[Low+:Width]),
          .wmask({Width{1'b1}})
      );

      assign data_rdata_bits[b][Low+:Width] = slice_rdata;
    end

    assign data_rdata[b] = data_rdata_bits[b];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      u2_valid <= 1'b0;
    end else if (u1_move) begin
      u2_valid <= !u1_killed;
    end else if (u2_move || u2_killed || !enable) begin
      u2_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (u1_move) begin
      u2_block <= u1_block;
      u2_spoiled <= w_valid && w_set == uop_set(
          u1_vaddr
      ) && (w_way == way0 || (two_lines && w_way == way1));
    end
  end

  // U3: both lines, with their data parity checked here
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      u3_valid_q <= 1'b0;
    end else if (u2_move) begin
      u3_valid_q <= !u2_killed;
    end else if (u3_leave) begin
      u3_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (u2_move) begin
      u3_block       <= u2_block;
      u3_block.found <= u2_block.found && !u2_spoiled;
      u3_set_hot     <= {UOP_WAYS{uop_set_hot(uop_set(u2_block.vaddr))}};
      u3_lines[0]    <= data_rdata[u2_block.way0[UOP_WAY_W-1]];
      u3_lines[1]    <= data_rdata[u2_block.way1[UOP_WAY_W-1]];
    end
  end

  logic [1:0][UOP_LINE_OPS-1:0] op_bad;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      for (int i = 0; i < UOP_LINE_OPS; i++) begin
        op_bad[l][i] = uop_op_parity(u3_lines[l][i]) != u3_lines[l][i].parity;
      end
    end
  end

  assign u3_valid = u3_valid_q && enable;
  assign u3_data_bad = u3_block.found &&
      (op_bad[0] != '0 || (u3_block.two_lines && op_bad[1] != '0));

  // Decide: the touches of a hit and the drops for parity are registered and land in the
  // next cycle. A decision there does not count a line that such a drop is removing.
  logic     [UOP_WAYS-1:0] drop_ways;
  logic                    drop_q;
  logic     [UOP_SETS-1:0] drop_set_q;
  logic     [UOP_WAYS-1:0] drop_ways_q;
  logic     [UOP_WAYS-1:0] dropping;
  logic                    parity_error_q;
  logic                    hit_q;
  logic                    hit_two_q;
  uop_way_t                hit_way0_q;
  uop_way_t                hit_way1_q;

  always_comb begin
    drop_ways = u3_block.tag_bad;
    if (u3_data_bad) begin
      drop_ways[u3_block.way0] = 1'b1;
      if (u3_block.two_lines) drop_ways[u3_block.way1] = 1'b1;
    end
    dropping = (drop_q && drop_set_q == u3_set_hot[0]) ? drop_ways_q : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_q         <= 1'b0;
      parity_error_q <= 1'b0;
      hit_q          <= 1'b0;
    end else begin
      drop_q         <= u3_valid && u3_decide && drop_ways != '0;
      parity_error_q <= u3_valid && u3_decide && (drop_ways & decide_valid & ~dropping) != '0;
      hit_q          <= u3_valid && u3_hit;
    end
  end

  always_ff @(posedge clk) begin
    drop_set_q  <= u3_set_hot[0];
    drop_ways_q <= drop_ways;
    touch_set_q <= u3_set_hot[0];
    hit_two_q   <= u3_block.two_lines;
    hit_way0_q  <= u3_block.way0;
    hit_way1_q  <= u3_block.way1;
  end

  always_comb begin
    for (int i = 0; i < UOP_LINES; i++) begin
      drop_line[i] = drop_q && drop_set_q[i/UOP_WAYS] && drop_ways_q[i%UOP_WAYS];
    end
  end

  // Touch the lines of a hit in the cycle after it
  logic     [UOP_PLRU_W-1:0] touch_next0;
  uop_way_t                  unused_victim0;
  uop_way_t                  unused_victim1;

  lvf_plru #(
      .WAYS(UOP_WAYS)
  ) u_plru_hit0 (
      .state      (touch_plru),
      .touch_valid(1'b1),
      .touch_way  (hit_way0_q),
      .next_state (touch_next0),
      .victim     (unused_victim0)
  );

  lvf_plru #(
      .WAYS(UOP_WAYS)
  ) u_plru_hit1 (
      .state      (touch_next0),
      .touch_valid(hit_two_q),
      .touch_way  (hit_way1_q),
      .next_state (hit_plru_value),
      .victim     (unused_victim1)
  );

  assign hit_plru_write      = hit_q ? touch_set_q : '0;

  assign events.lookup       = u3_valid && u3_decide;
  assign events.hit          = u3_valid && u3_hit;
  assign events.parity_error = parity_error_q;

  // -------------------------------------------------------------------------
  // Fill: choose the way of one line per cycle, then write it from flops
  // -------------------------------------------------------------------------

  lvf_uop_fill u_fill (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable),
      .ctx         (ctx_q),
      .fill_stop   (fill_stop),
      .fill_valid  (fill_valid),
      .fill        (fill),
      .fl_set_hot  (fl_set_hot),
      .choose_valid(choose_valid),
      .choose_key  (choose_key),
      .choose_plru (choose_plru),
      .w_valid     (w_valid),
      .w_set       (w_set),
      .w_bank      (w_bank),
      .w_row       (w_row),
      .w_tag       (w_tag),
      .w_wmask     (w_wmask),
      .w_line      (w_line),
      .w_line_hot  (w_line_hot),
      .w_stray_hot (w_stray_hot),
      .w_set_hot   (w_set_hot),
      .w_way       (w_way),
      .w_key       (w_key),
      .w_global    (w_global),
      .w_asid      (w_asid),
      .w_plru      (w_plru)
  );

endmodule
