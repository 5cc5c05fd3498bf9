// Micro-op cache context and invalidation

module lvf_uop_context
  import lvf_pkg::*;
  import lvf_uop_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input be_redirect_t be_redirect,

    // Context of new tags and the registered clears
    output uop_ctx_t ctx,
    output logic     clear_all,
    output logic     clear_asid,
    output asid_t    clear_asid_value,

    // Fill dropped by this redirect
    output logic fill_stop
);

  uop_ctx_t                                   ctx_q;
  logic     [PMP_ENTRIES-1:0][           7:0] pmpcfg_q;
  logic     [PMP_ENTRIES-1:0][PMP_ADDR_W-1:0] pmpaddr_q;
  uop_ctx_t                                   ctx_next;
  logic                                       pmp_change;
  logic                                       clear_all_q;
  logic                                       clear_asid_q;
  asid_t                                      clear_asid_value_q;

  assign ctx              = ctx_q;
  assign clear_all        = clear_all_q;
  assign clear_asid       = clear_asid_q;
  assign clear_asid_value = clear_asid_value_q;

  // Map the redirect's context onto the tag fields
  always_comb begin
    ctx_next.priv = be_redirect.ctx.priv;
    ctx_next.asid = be_redirect.ctx.satp_asid;
    if (be_redirect.ctx.priv == PRIV_M || be_redirect.ctx.satp_mode == SATP_BARE) begin
      ctx_next.mode = UOP_MODE_OFF;
    end else if (be_redirect.ctx.satp_mode == SATP_SV48) begin
      ctx_next.mode = UOP_MODE_SV48;
    end else begin
      ctx_next.mode = UOP_MODE_SV39;
    end
  end

  // Hold the context and PMP settings of the last redirect
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_q.mode <= UOP_MODE_OFF;
      ctx_q.priv <= PRIV_M;
      ctx_q.asid <= '0;
      pmpcfg_q   <= '0;
      pmpaddr_q  <= '0;
    end else if (be_redirect.valid) begin
      ctx_q     <= ctx_next;
      pmpcfg_q  <= be_redirect.ctx.pmpcfg;
      pmpaddr_q <= be_redirect.ctx.pmpaddr;
    end
  end

  // Lines are not checked against PMP on a hit, so new PMP settings clear them all. The clear
  // is registered to keep the redirect port off the valid flops, and U1 masks it meanwhile.
  assign pmp_change = be_redirect.ctx.pmpcfg != pmpcfg_q || be_redirect.ctx.pmpaddr != pmpaddr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_all_q  <= 1'b0;
      clear_asid_q <= 1'b0;
    end else begin
      clear_all_q <= be_redirect.valid && (be_redirect.fence_i || pmp_change ||
          (be_redirect.sfence.valid && !be_redirect.sfence.asid_valid));
      clear_asid_q <= be_redirect.valid && be_redirect.sfence.valid &&
          be_redirect.sfence.asid_valid;
    end
  end

  always_ff @(posedge clk) begin
    clear_asid_value_q <= be_redirect.sfence.asid;
  end

  // Drop the fill on a redirect that clears lines or changes the context of its tag. Other
  // redirects leave the fetched bytes valid, so the fill carries on.
  assign fill_stop = be_redirect.valid && (be_redirect.fence_i || be_redirect.sfence.valid ||
      pmp_change || ctx_next != ctx_q);

  // The redirect is read only for its context and invalidations
  logic unused_inputs;
  assign unused_inputs = ^{be_redirect.kind, be_redirect.ptr, be_redirect.offset,
      be_redirect.target, be_redirect.taken, be_redirect.sfence.addr_valid,
      be_redirect.sfence.addr, be_redirect.ctx.satp_ppn};

endmodule
