// APB register block

module lvf_regs (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        apb_psel,
    input  logic                        apb_penable,
    input  logic                        apb_pwrite,
    input  logic                 [11:0] apb_paddr,
    input  logic                 [31:0] apb_pwdata,
    input  logic                 [ 3:0] apb_pstrb,
    output logic                 [31:0] apb_prdata,
    output logic                        apb_pready,
    output logic                        apb_pslverr,
    output lvf_pkg::cfg_enable_t        cfg,
    input  logic                        init_done,
    input  logic                        parity_error
);

  import lvf_pkg::*;

  localparam int unsigned DATA_W = 32;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_PARITY_ERRORS = 12'h010;

  // Fixed values
  localparam logic [DATA_W-1:0] ID_VALUE = 32'h4C56_4645;
  localparam logic [DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  // CTRL fields
  localparam int unsigned CTRL_W = 9;
  localparam logic [CTRL_W-1:0] CTRL_RESET = 9'h1FF;
  localparam int unsigned CTRL_UOP_CACHE = 0;
  localparam int unsigned CTRL_PREFETCH = 1;
  localparam int unsigned CTRL_NLP = 2;
  localparam int unsigned CTRL_UBTB = 3;
  localparam int unsigned CTRL_TAGE = 4;
  localparam int unsigned CTRL_SC = 5;
  localparam int unsigned CTRL_ITTAGE = 6;
  localparam int unsigned CTRL_RAS = 7;
  localparam int unsigned CTRL_FUSION = 8;

  // STATUS fields
  localparam int unsigned STATUS_INIT_DONE = 0;

  typedef enum logic [2:0] {
    REG_NONE,
    REG_ID,
    REG_VERSION,
    REG_CTRL,
    REG_STATUS,
    REG_PARITY_ERRORS
  } reg_sel_e;

  reg_sel_e              sel;
  logic                  access;
  logic                  read_only;
  logic                  ctrl_write;
  logic     [CTRL_W-1:0] ctrl_q;
  logic     [CTRL_W-1:0] ctrl_next;
  logic     [DATA_W-1:0] read_value;
  logic     [DATA_W-1:0] parity_errors_q;

  // Decode the address
  always_comb begin
    case (apb_paddr)
      ADDR_ID:            sel = REG_ID;
      ADDR_VERSION:       sel = REG_VERSION;
      ADDR_CTRL:          sel = REG_CTRL;
      ADDR_STATUS:        sel = REG_STATUS;
      ADDR_PARITY_ERRORS: sel = REG_PARITY_ERRORS;
      default:            sel = REG_NONE;
    endcase
  end

  assign read_only   = (sel == REG_ID) || (sel == REG_VERSION) || (sel == REG_STATUS)
      || (sel == REG_PARITY_ERRORS);

  // Complete every access phase in one cycle, never in reset
  assign access = apb_psel && apb_penable && rst_n;
  assign apb_pready = rst_n;
  assign apb_pslverr = access && ((sel == REG_NONE) || (apb_pwrite && read_only));

  // Write CTRL through the byte strobes
  assign ctrl_write = access && apb_pwrite && (sel == REG_CTRL);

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

  // Count parity errors, saturating
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_errors_q <= '0;
    end else if (parity_error && (parity_errors_q != '1)) begin
      parity_errors_q <= parity_errors_q + 1'b1;
    end
  end

  // Read
  always_comb begin
    read_value = '0;
    case (sel)
      REG_ID:            read_value = ID_VALUE;
      REG_VERSION:       read_value = VERSION_VALUE;
      REG_CTRL:          read_value[CTRL_W-1:0] = ctrl_q;
      REG_STATUS:        read_value[STATUS_INIT_DONE] = init_done;
      REG_PARITY_ERRORS: read_value = parity_errors_q;
      default:           read_value = '0;
    endcase
  end

  assign apb_prdata    = (access && !apb_pwrite) ? read_value : '0;

  // Drive the enables
  assign cfg.uop_cache = ctrl_q[CTRL_UOP_CACHE];
  assign cfg.prefetch  = ctrl_q[CTRL_PREFETCH];
  assign cfg.nlp       = ctrl_q[CTRL_NLP];
  assign cfg.ubtb      = ctrl_q[CTRL_UBTB];
  assign cfg.tage      = ctrl_q[CTRL_TAGE];
  assign cfg.sc        = ctrl_q[CTRL_SC];
  assign cfg.ittage    = ctrl_q[CTRL_ITTAGE];
  assign cfg.ras       = ctrl_q[CTRL_RAS];
  assign cfg.fusion    = ctrl_q[CTRL_FUSION];

endmodule
