// APB register block

module lvf_regs
  import lvf_pkg::*;
  import lvf_perf_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         apb_psel,
    input  logic                         apb_penable,
    input  logic                         apb_pwrite,
    input  logic        [APB_ADDR_W-1:0] apb_paddr,
    input  logic        [          31:0] apb_pwdata,
    input  logic        [           3:0] apb_pstrb,
    output logic        [          31:0] apb_prdata,
    output logic                         apb_pready,
    output logic                         apb_pslverr,
    output cfg_enable_t                  cfg,
    input  logic                         init_done,
    input  top_events_t                  top_events,
    input  mem_events_t                  mem_events,
    input  uop_events_t                  uop_events
);

  localparam int unsigned DATA_W = 32;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_PARITY_ERRORS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_PERF_CTRL = 12'h014;

  // Counter window: 0x100 + 8k for the low word, +4 for the high word
  localparam logic [3:0] COUNTER_PAGE = 4'h1;

  // Fixed values
  localparam logic [DATA_W-1:0] ID_VALUE = 32'h4C56_4645;
  localparam logic [DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  // CTRL fields
  localparam int unsigned CTRL_W = 10;
  localparam logic [CTRL_W-1:0] CTRL_RESET = 10'h3FF;
  localparam int unsigned CTRL_UOP_CACHE = 0;
  localparam int unsigned CTRL_PREFETCH = 1;
  localparam int unsigned CTRL_NLP = 2;
  localparam int unsigned CTRL_UBTB = 3;
  localparam int unsigned CTRL_TAGE = 4;
  localparam int unsigned CTRL_SC = 5;
  localparam int unsigned CTRL_ITTAGE = 6;
  localparam int unsigned CTRL_RAS = 7;
  localparam int unsigned CTRL_FUSION = 8;
  localparam int unsigned CTRL_LOCAL = 9;

  // STATUS and PERF_CTRL fields
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned PERF_CTRL_FREEZE = 0;
  localparam int unsigned PERF_CTRL_CLEAR = 1;

  typedef enum logic [2:0] {
    REG_NONE,
    REG_ID,
    REG_VERSION,
    REG_CTRL,
    REG_STATUS,
    REG_PARITY_ERRORS,
    REG_PERF_CTRL,
    REG_COUNTER
  } reg_sel_e;

  reg_sel_e                        sel;
  reg_sel_e                        sel_q;
  perf_index_t                     counter_index;
  logic                            counter_high;
  logic                            counter_mapped;
  perf_index_t                     counter_index_q;
  logic                            counter_high_q;
  logic                            setup;
  logic                            access;
  logic                            read;
  logic                            read_only;
  logic                            read_only_q;
  logic        [       DATA_W-1:0] write_data_q;
  logic        [     DATA_W/8-1:0] write_strobe_q;
  logic                            ctrl_write;
  logic                            perf_ctrl_write;
  logic        [       CTRL_W-1:0] ctrl_q;
  logic        [       CTRL_W-1:0] ctrl_next;
  logic        [       DATA_W-1:0] read_value;
  logic        [       DATA_W-1:0] parity_errors_q;
  logic                            freeze_q;
  logic                            clear;
  perf_count_t [PERF_COUNTERS-1:0] count;
  perf_count_t                     counter_value;
  logic                            high_valid_q;
  perf_index_t                     high_index_q;
  logic        [       DATA_W-1:0] high_q;

  // Decode the address
  assign counter_index = apb_paddr[3+:PERF_INDEX_W];
  assign counter_high = apb_paddr[2];
  assign counter_mapped = (apb_paddr[APB_ADDR_W-1:8] == COUNTER_PAGE) && (apb_paddr[1:0] == '0)
      && (counter_index < PERF_INDEX_W'(PERF_COUNTERS));

  always_comb begin
    case (apb_paddr)
      ADDR_ID:            sel = REG_ID;
      ADDR_VERSION:       sel = REG_VERSION;
      ADDR_CTRL:          sel = REG_CTRL;
      ADDR_STATUS:        sel = REG_STATUS;
      ADDR_PARITY_ERRORS: sel = REG_PARITY_ERRORS;
      ADDR_PERF_CTRL:     sel = REG_PERF_CTRL;
      default:            sel = counter_mapped ? REG_COUNTER : REG_NONE;
    endcase
  end

  assign read_only = (sel == REG_ID) || (sel == REG_VERSION) || (sel == REG_STATUS)
      || (sel == REG_PARITY_ERRORS);

  // Register the decode and the write data in the setup phase, where APB already holds them
  // stable, to keep the address decode off the counter adders.
  assign setup = apb_psel && !apb_penable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_q           <= REG_NONE;
      read_only_q     <= 1'b0;
      counter_index_q <= '0;
      counter_high_q  <= 1'b0;
      write_data_q    <= '0;
      write_strobe_q  <= '0;
    end else if (setup) begin
      sel_q           <= sel;
      read_only_q     <= read_only;
      counter_index_q <= counter_index;
      counter_high_q  <= counter_high;
      write_data_q    <= apb_pwdata;
      write_strobe_q  <= apb_pstrb;
    end
  end

  // Complete every access phase in one cycle, never in reset
  assign access = apb_psel && apb_penable && rst_n;
  assign read = access && !apb_pwrite;
  assign apb_pready = rst_n;
  assign apb_pslverr = access && ((sel_q == REG_NONE) || (apb_pwrite && read_only_q));

  // Write CTRL through the byte strobes
  assign ctrl_write = access && apb_pwrite && (sel_q == REG_CTRL);

  always_comb begin
    ctrl_next = ctrl_q;
    for (int b = 0; b < CTRL_W; b++) begin
      if (apb_pstrb[b/8]) begin
        ctrl_next[b] = apb_pwdata[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_q <= CTRL_RESET;
    end else if (ctrl_write) begin
      ctrl_q <= ctrl_next;
    end
  end

  // Write PERF_CTRL: FREEZE holds, CLEAR acts in the write cycle only
  assign perf_ctrl_write = access && apb_pwrite && (sel_q == REG_PERF_CTRL) && apb_pstrb[0];
  assign clear = perf_ctrl_write && apb_pwdata[PERF_CTRL_CLEAR];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freeze_q <= 1'b0;
    end else if (perf_ctrl_write) begin
      freeze_q <= apb_pwdata[PERF_CTRL_FREEZE];
    end
  end

  // Count the parity events of both caches, saturating. Every saturated sum is built from the
  // register alone and the late events pick one, because the cache's event comes at the end of
  // its valid bit read.
  logic [       1:0] parity_events;
  logic [DATA_W-1:0] parity_sum    [4];

  assign parity_events = 2'(mem_events.parity_error) + 2'(uop_events.parity_error);

  always_comb begin
    for (int step = 0; step < 4; step++) begin
      if (parity_errors_q > ~DATA_W'(step)) begin
        parity_sum[step] = '1;
      end else begin
        parity_sum[step] = parity_errors_q + DATA_W'(step);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_errors_q <= '0;
    end else begin
      parity_errors_q <= parity_sum[parity_events];
    end
  end

  // Register a counter write in its setup phase. APB follows every setup
  // phase with its access phase, and the pulse lands there, early enough to
  // pick the written sum after the adders.
  logic counter_write_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counter_write_q <= 1'b0;
    end else begin
      counter_write_q <= setup && apb_pwrite && (sel == REG_COUNTER);
    end
  end

  // Performance counters
  lvf_regs_counters u_counters (
      .clk         (clk),
      .rst_n       (rst_n),
      .freeze      (freeze_q),
      .clear       (clear),
      .write       (counter_write_q),
      .write_index (counter_index_q),
      .write_high  (counter_high_q),
      .write_data  (write_data_q),
      .write_strobe(write_strobe_q),
      .top_events  (top_events),
      .mem_events  (mem_events),
      .uop_events  (uop_events),
      .count       (count)
  );

  // Pad the read mux to a power of two, so no index passes the end
  perf_count_t [2**PERF_INDEX_W-1:0] count_padded;

  always_comb begin
    count_padded = '0;
    count_padded[PERF_COUNTERS-1:0] = count;
  end

  assign counter_value = count_padded[counter_index_q];

  // Keep the high half of each low-word read for the high-word read after it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_valid_q <= 1'b0;
      high_index_q <= '0;
      high_q       <= '0;
    end else if (read && (sel_q == REG_COUNTER) && !counter_high_q) begin
      high_valid_q <= 1'b1;
      high_index_q <= counter_index_q;
      high_q       <= counter_value[PERF_COUNT_W-1:DATA_W];
    end
  end

  // Read
  always_comb begin
    read_value = '0;
    case (sel_q)
      REG_ID:            read_value = ID_VALUE;
      REG_VERSION:       read_value = VERSION_VALUE;
      REG_CTRL:          read_value[CTRL_W-1:0] = ctrl_q;
      REG_STATUS:        read_value[STATUS_INIT_DONE] = init_done;
      REG_PARITY_ERRORS: read_value = parity_errors_q;
      REG_PERF_CTRL:     read_value[PERF_CTRL_FREEZE] = freeze_q;
      REG_COUNTER: begin
        if (!counter_high_q) begin
          read_value = counter_value[DATA_W-1:0];
        end else if (high_valid_q && (high_index_q == counter_index_q)) begin
          read_value = high_q;
        end else begin
          read_value = counter_value[PERF_COUNT_W-1:DATA_W];
        end
      end
      default:           read_value = '0;
    endcase
  end

  assign apb_prdata     = read ? read_value : '0;

  // Drive the enables
  assign cfg.uop_cache  = ctrl_q[CTRL_UOP_CACHE];
  assign cfg.prefetch   = ctrl_q[CTRL_PREFETCH];
  assign cfg.nlp        = ctrl_q[CTRL_NLP];
  assign cfg.ubtb       = ctrl_q[CTRL_UBTB];
  assign cfg.tage       = ctrl_q[CTRL_TAGE];
  assign cfg.sc         = ctrl_q[CTRL_SC];
  assign cfg.ittage     = ctrl_q[CTRL_ITTAGE];
  assign cfg.ras        = ctrl_q[CTRL_RAS];
  assign cfg.fusion     = ctrl_q[CTRL_FUSION];
  assign cfg.local_hist = ctrl_q[CTRL_LOCAL];

endmodule
