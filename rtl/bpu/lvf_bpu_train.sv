// BPU training hold

module lvf_bpu_train
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
  import lvf_ras_pkg::*;
  import lvf_ittage_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       init_done,
    input  logic                     [  FTB_BANKS-1:0] ftb_wbuf_full,
           lvf_bpu_update_if.bpu                       update,
    output logic                                       held,
    output logic                                       done,
    output train_req_t                                 train,
    output logic                     [  FTB_SEQ_W-1:0] ftb_stamp,
    output logic                                       ftb_push,
    output ftb_payload_t                               payload,
    output region_e                                    region,
    output logic                                       taken,
    output logic                                       taken_is_br,
    output logic                                       br_before,
    output logic                                       is_rvc,
    output logic                                       fall_valid,
    output logic                                       two_br,
    output hist_state_t                                tage_hist,
    output lvf_tage_pkg::tage_meta_t                   tage_meta,
    output lvf_tage_pkg::sc_meta_t                     sc_meta,
    output local_ptrs_t                                local_ptr,
    output local_meta_t                                local_meta,
    output ras_action_t                                ras_action,
    output ras_slot_t                                  ras_tosw,
    output logic                                       ittage_valid,
    output folded_hist_t                               ittage_hist,
    output logic                     [PATH_HIST_W-1:0] ittage_path,
    output logic                                       ittage_mispredict,
    output logic                                       ittage_base_right,
    output ittage_meta_t                               ittage_meta
);

  // Training fields of the return stack and ITTAGE, held beside the request
  typedef struct packed {
    logic                   cfi_is_call;
    logic                   cfi_is_ret;
    vaddr_t                 cfi_return;
    logic                   mispredict;
    logic                   base_right;
    logic [PATH_HIST_W-1:0] path_hist;
    folded_hist_t           folded_hist;
    ittage_meta_t           ittage_meta;
    ras_slot_t              ras_tosw;
  } target_train_t;

  logic                held_q;
  train_req_t          train_q;
  target_train_t       target_q;
  logic                accept;
  logic          [1:0] entry_br;

  // Apply one request at a time, to every table in one cycle
  assign done = held_q && !(train_q.ftb_write && ftb_wbuf_full[ftb_bank(train_q.start_pc)]);
  assign ftb_push = done && train_q.ftb_write;
  assign update.ready = rst_n && init_done && (!held_q || done);
  assign accept = update.valid && update.ready;
  assign held = held_q;
  assign train = train_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else if (accept) begin
      held_q <= 1'b1;
    end else if (done) begin
      held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      train_q.start_pc    <= update.start_pc;
      train_q.ftb_way     <= update.meta.ftb_way;
      train_q.old_hit     <= update.old_hit;
      train_q.ftb_write   <= update.ftb_write;
      train_q.entry_known <= update.ftb_write || update.old_hit;
      train_q.entry       <= update.ftb_write ? update.new_entry : update.old_entry;
      train_q.br_valid    <= update.br_valid;
      train_q.br_taken    <= update.br_taken;
      train_q.cfi_valid   <= update.cfi_valid;
      train_q.cfi_taken   <= update.cfi_taken;
      train_q.cfi_offset  <= update.cfi_offset;
      train_q.cfi_kind    <= update.cfi_kind;
      train_q.cfi_target  <= update.cfi_target;
      ftb_stamp           <= update.meta.ftb_stamp;
    end
  end


  // Hold the TAGE-SC and local history inputs with the packet
  always_ff @(posedge clk) begin
    if (accept) begin
      tage_hist <= '{
          ghist_ptr: update.snapshot.ghist_ptr,
          path_hist: update.snapshot.path_hist,
          folded_hist: update.snapshot.folded_hist
      };
      tage_meta <= update.meta.tage_meta;
      sc_meta <= update.meta.sc_meta;
      local_ptr <= update.snapshot.local_ptr;
      local_meta <= update.meta.local_meta;
    end
  end

  // Hold what the return stack and ITTAGE train from
  always_ff @(posedge clk) begin
    if (accept) begin
      target_q.cfi_is_call <= update.cfi_is_call;
      target_q.cfi_is_ret <= update.cfi_is_ret;
      target_q.cfi_return <= update.start_pc + VADDR_W'({update.cfi_offset, 1'b0}) +
          (update.cfi_is_rvc ? VADDR_W'(2) : VADDR_W'(4));
      target_q.mispredict <= update.mispredict;
      target_q.base_right <= update.old_hit && update.old_entry.slot[1].valid &&
          update.old_entry.slot[1].offset == update.cfi_offset &&
          update.old_entry.slot[1].target == update.cfi_target;
      target_q.path_hist <= update.snapshot.path_hist;
      target_q.folded_hist <= update.snapshot.folded_hist;
      target_q.ittage_meta <= update.meta.ittage_meta;
      target_q.ras_tosw <= {update.snapshot.ras_tosw_wrap, update.snapshot.ras_tosw};
    end
  end

  // Derive what the tables need from the held packet
  always_comb begin
    payload = ftb_pack(train_q.start_pc, train_q.entry);
    region = jmp_region(train_q.start_pc, train_q.cfi_target);
    taken = train_q.cfi_valid && train_q.cfi_taken;
    taken_is_br = train_q.cfi_kind == CFI_BRANCH;
    br_before = taken_is_br ? &train_q.br_valid : |train_q.br_valid;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      entry_br[slot] = train_q.entry.slot[slot].valid &&
          train_q.entry.slot[slot].kind == CFI_BRANCH;
    end
    two_br = &entry_br;
    fall_valid = train_q.entry_known && |entry_br &&
        !(train_q.entry.slot[1].valid && train_q.entry.slot[1].kind != CFI_BRANCH) &&
        train_q.entry.fall_through != '0 &&
        train_q.entry.fall_through <= block_end_t'(BLOCK_PARCELS);
    is_rvc = 1'b0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (train_q.entry.slot[slot].valid &&
          train_q.entry.slot[slot].offset == train_q.cfi_offset) begin
        is_rvc = train_q.entry.slot[slot].is_rvc;
      end
    end
  end

  // Return stack commit and ITTAGE training
  assign ras_action = '{
          push: taken && target_q.cfi_is_call,
          pop: taken && target_q.cfi_is_ret,
          addr: target_q.cfi_return
      };
  assign ras_tosw = target_q.ras_tosw;

  assign ittage_valid = done && taken && train_q.cfi_kind == CFI_JALR && !target_q.cfi_is_ret;
  assign ittage_hist = target_q.folded_hist;
  assign ittage_path = target_q.path_hist;
  assign ittage_mispredict = target_q.mispredict;
  assign ittage_base_right = target_q.base_right;
  assign ittage_meta = target_q.ittage_meta;

  // Collect the fields that no table trains from
  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;
  assign unused_fields = ^{
      update.snapshot.ghist_ptr,
      update.snapshot.hist_oldest,
      update.snapshot.ras_ssp,
      update.snapshot.ras_sctr,
      update.snapshot.ras_tosr,
      update.snapshot.ras_top,
      update.snapshot.ras_tosr_wrap,
      update.snapshot.ras_tosr_valid,
      update.meta.nlp_hit,
      update.meta.ubtb_hit,
      update.meta.ftb_hit,
      update.meta.bim_ctr,
      update.false_hit,
      update.pred
  };
  // verilator lint_on UNUSEDSIGNAL

endmodule
