// PMP checker

module lvf_pmp
  import lvf_pkg::*;
  import lvf_mem_pkg::*;
#(
    parameter int unsigned PORTS = LINES
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         load,
    input  priv_e                                        priv,
    input  logic       [PMP_ENTRIES-1:0][           7:0] pmpcfg,
    input  logic       [PMP_ENTRIES-1:0][PMP_ADDR_W-1:0] pmpaddr,
    input  line_addr_t [      PORTS-1:0]                 line_addr,
    output logic       [      PORTS-1:0]                 allow
);

  // Bounds are kept in 64-byte granules
  localparam int unsigned GRANULE_SHIFT = 4;
  localparam int unsigned GRANULE_W = PMP_ADDR_W - GRANULE_SHIFT;

  localparam int unsigned CFG_X = 2;
  localparam int unsigned CFG_A_LO = 3;
  localparam int unsigned CFG_L = 7;

  typedef logic [GRANULE_W-1:0] granule_t;

  priv_e                       priv_q;
  pmp_mode_e [PMP_ENTRIES-1:0] mode_q;
  logic      [PMP_ENTRIES-1:0] lock_q;
  logic      [PMP_ENTRIES-1:0] exec_q;
  granule_t  [PMP_ENTRIES-1:0] bound_q;
  granule_t  [PMP_ENTRIES-1:0] mask_q;

  granule_t  [PMP_ENTRIES-1:0] napot_mask;

  // Decode NAPOT sizes: with address bits 2:0 read as ones, granule bit j is ignored
  // when pmpaddr bits j+3 to 3 are all ones
  always_comb begin
    for (int i = 0; i < PMP_ENTRIES; i++) begin
      granule_t low;
      low = pmpaddr[i][PMP_ADDR_W-2:GRANULE_SHIFT-1];
      napot_mask[i] = low & ~(low + granule_t'(1));
    end
  end

  // Load decoded entries with the context
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      priv_q <= PRIV_M;
      mode_q <= '{default: PMP_OFF};
      lock_q <= '0;
      exec_q <= '0;
    end else if (load) begin
      priv_q <= priv;
      for (int i = 0; i < PMP_ENTRIES; i++) begin
        mode_q[i] <= pmp_mode_e'(pmpcfg[i][CFG_A_LO+:2]);
        lock_q[i] <= pmpcfg[i][CFG_L];
        exec_q[i] <= pmpcfg[i][CFG_X];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      for (int i = 0; i < PMP_ENTRIES; i++) begin
        bound_q[i] <= pmpaddr[i][PMP_ADDR_W-1:GRANULE_SHIFT];
        mask_q[i]  <= (pmpcfg[i][CFG_A_LO+:2] == PMP_NAPOT) ? napot_mask[i] : '0;
      end
    end
  end

  // Return a < b from a tree of chunk compares, not a ripple chain, because the bounds check gates
  // the MSHR allocation at F2
  localparam int unsigned CHUNK_W = 8;
  localparam int unsigned CHUNKS = (GRANULE_W + CHUNK_W - 1) / CHUNK_W;

  function automatic logic less(granule_t a, granule_t b);
    logic [CHUNKS*CHUNK_W-1:0] wide_a;
    logic [CHUNKS*CHUNK_W-1:0] wide_b;
    logic [CHUNKS-1:0] chunk_less;
    logic [CHUNKS-1:0] chunk_equal;
    logic result;
    wide_a = (CHUNKS * CHUNK_W)'(a);
    wide_b = (CHUNKS * CHUNK_W)'(b);
    for (int c = 0; c < CHUNKS; c++) begin
      chunk_less[c]  = wide_a[c*CHUNK_W+:CHUNK_W] < wide_b[c*CHUNK_W+:CHUNK_W];
      chunk_equal[c] = wide_a[c*CHUNK_W+:CHUNK_W] == wide_b[c*CHUNK_W+:CHUNK_W];
    end
    result = 1'b0;
    for (int c = 0; c < CHUNKS; c++) begin
      result = chunk_less[c] || (chunk_equal[c] && result);
    end
    return result;
  endfunction

  // Match and decide per line
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    granule_t                   granule;
    logic     [PMP_ENTRIES-1:0] below;
    logic     [PMP_ENTRIES-1:0] match;

    assign granule = GRANULE_W'(line_addr[p]);

    always_comb begin
      for (int i = 0; i < PMP_ENTRIES; i++) begin
        below[i] = less(granule, bound_q[i]);
      end
    end

    always_comb begin
      for (int i = 0; i < PMP_ENTRIES; i++) begin
        case (mode_q[i])
          PMP_TOR: match[i] = below[i] && ((i == 0) || !below[(i>0)?i-1 : 0]);
          PMP_NA4, PMP_NAPOT: match[i] = ((granule ^ bound_q[i]) & ~mask_q[i]) == '0;
          default: match[i] = 1'b0;
        endcase
      end
    end

    // Take the lowest matching entry as a one-hot AND-OR, not a chain of muxes, because this
    // check gates the MSHR allocation at F2
    logic [PMP_ENTRIES-1:0] lower;
    logic [PMP_ENTRIES-1:0] first;
    logic [PMP_ENTRIES-1:0] entry_allow;

    always_comb begin
      for (int i = 0; i < PMP_ENTRIES; i++) begin
        lower[i] = 1'b0;
        for (int k = 0; k < i; k++) lower[i] = lower[i] || match[k];
        first[i] = match[i] && !lower[i];
        entry_allow[i] = exec_q[i] || ((priv_q == PRIV_M) && !lock_q[i]);
      end
      allow[p] = ((first & entry_allow) != '0) || ((match == '0) && (priv_q == PRIV_M));
    end
  end

endmodule
