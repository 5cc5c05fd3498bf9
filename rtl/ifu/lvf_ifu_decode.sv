// Predecode and fusion stages

module lvf_ifu_decode
  import lvf_pkg::*;
  import lvf_ifu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fusion,

    // Kills of this cycle
    input logic     be_flush,
    input logic     ifu_redirect,
    input ftq_ptr_t redirect_ptr,
    input logic     override,
    input ftq_ptr_t override_ptr,

    // Faulting redirect target
    input  logic       fault_valid,
    input  ftq_ptr_t   fault_ptr,
    input  vaddr_t     fault_vaddr,
    input  exc_cause_e fault_cause,
    output logic       fault_load,

    // Window response
    input  logic                         resp_valid,
    output logic                         resp_ready,
    input  ftq_ptr_t                     resp_ptr,
    input  vaddr_t                       resp_vaddr,
    input  logic       [WINDOW_BITS-1:0] resp_data,
    input  logic       [            1:0] resp_exc_valid,
    input  exc_cause_e [            1:0] resp_exc_cause,
    input  logic                         resp_global,
    output logic                         resp_take,

    // Merge into F5
    input ftq_ptr_t next_ptr,
    input logic     f4_dead,
    input logic     f4_leave,
    input logic     f4_skip,

    // F4 block
    output logic                            f4_valid,
    output logic                            f4_killed,
    output block_info_t                     f4_block,
    output lane_op_t    [  IFU_OPS_MAX-1:0] f4_lanes,
    output logic        [ LANE_COUNT_W-1:0] f4_lane_count,
    output parcel_chk_t [BLOCK_PARCELS-1:0] f4_chk,
    output vaddr_t      [BLOCK_PARCELS-1:0] f4_target
);

  // Split of a direct target into the bits summed and the bits selected
  localparam int unsigned LOW_W = TARGET_OFFSET_W;
  localparam int unsigned HIGH_W = VADDR_W - TARGET_OFFSET_W;

  // F3
  logic                             f3_valid;
  ftq_ptr_t                         f3_ptr;
  vaddr_t                           f3_vaddr;
  logic         [  WINDOW_BITS-1:0] f3_data;
  logic         [              1:0] f3_exc_valid;
  exc_cause_e   [              1:0] f3_exc_cause;
  logic                             f3_fault_block;
  logic                             f3_global;

  // F4
  parcel_t      [BLOCK_PARCELS-1:0] f4_parcels;
  parcel_info_t [BLOCK_PARCELS-1:0] f4_info;
  logic         [BLOCK_PARCELS-1:0] f4_start_plain;
  logic         [BLOCK_PARCELS-1:0] f4_start_skip;
  logic         [       HIGH_W-1:0] f4_high_inc;
  logic         [       HIGH_W-1:0] f4_high_dec;

  // -------------------------------------------------------------------------
  // Stage movement
  // -------------------------------------------------------------------------

  logic                             f4_free;
  logic                             f3_free;
  logic                             f3_killed;
  logic                             f3_dead;
  logic                             f3_move;
  logic                             resp_killed;

  assign f4_killed = entry_killed(
      f4_block.ptr, be_flush, ifu_redirect, redirect_ptr, override, override_ptr
  );
  assign f3_killed = entry_killed(
      f3_ptr, be_flush, ifu_redirect, redirect_ptr, override, override_ptr
  );
  assign resp_killed = entry_killed(
      resp_ptr, be_flush, ifu_redirect, redirect_ptr, override, override_ptr
  );

  // A copy that the other path already served is dropped at once
  assign f3_dead = f3_valid && ftq_younger(next_ptr, f3_ptr);
  assign f4_free = !f4_valid || f4_dead || f4_leave;
  assign f3_free = !f3_valid || f3_dead || f4_free;
  assign f3_move = f3_valid && f4_free && !f3_killed && !f3_dead;

  assign fault_load = fault_valid && f3_free && !be_flush;
  assign resp_ready = rst_n && f3_free && !fault_valid;
  assign resp_take = resp_valid && resp_ready && !resp_killed;

  // -------------------------------------------------------------------------
  // F3: predecode
  // -------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f3_valid <= 1'b0;
    end else if (fault_load || resp_take) begin
      f3_valid <= 1'b1;
    end else if (f3_move || f3_killed || f3_dead) begin
      f3_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fault_load) begin
      f3_ptr         <= fault_ptr;
      f3_vaddr       <= fault_vaddr;
      f3_data        <= '0;
      f3_exc_valid   <= 2'b11;
      f3_exc_cause   <= {fault_cause, fault_cause};
      f3_fault_block <= 1'b1;
      f3_global      <= 1'b0;
    end else if (resp_take) begin
      f3_ptr         <= resp_ptr;
      f3_vaddr       <= resp_vaddr;
      f3_data        <= resp_data;
      f3_exc_valid   <= resp_exc_valid;
      f3_exc_cause   <= resp_exc_cause;
      f3_fault_block <= 1'b0;
      f3_global      <= resp_global;
    end
  end

  parcel_t      [BLOCK_PARCELS-1:0] f3_parcels;
  parcel_info_t [BLOCK_PARCELS-1:0] f3_info;
  logic         [BLOCK_PARCELS-1:0] f3_start_plain;
  logic         [BLOCK_PARCELS-1:0] f3_start_skip;

  lvf_predecode u_predecode (
      .data       (f3_data),
      .page_offset(f3_vaddr[11:1]),
      .exc_valid  (f3_exc_valid),
      .exc_cause  (f3_exc_cause),
      .parcels    (f3_parcels),
      .info       (f3_info),
      .start_plain(f3_start_plain),
      .start_skip (f3_start_skip)
  );

  // Prepare the upper bits of the start plus and minus one for the targets
  pc_upper_t              f3_upper_inc;
  logic      [HIGH_W-1:0] f3_high_inc;
  logic      [HIGH_W-1:0] f3_high_dec;
  logic                   f3_fill_ok;

  assign f3_upper_inc = f3_vaddr[VADDR_W-1:6] + pc_upper_t'(1);
  assign f3_high_inc  = f3_vaddr[VADDR_W-1:LOW_W] + HIGH_W'(1);
  assign f3_high_dec  = f3_vaddr[VADDR_W-1:LOW_W] - HIGH_W'(1);

  // Keep windows with an exception or a page crossing out of the micro-op cache
  assign f3_fill_ok   = !f3_fault_block && f3_exc_valid == '0 && !(&f3_vaddr[11:5]);

  // -------------------------------------------------------------------------
  // F4: fusion and placement
  // -------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f4_valid <= 1'b0;
    end else if (f3_move) begin
      f4_valid <= 1'b1;
    end else if (f4_leave || f4_killed || f4_dead) begin
      f4_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (f3_move) begin
      f4_block.ptr         <= f3_ptr;
      f4_block.start_pc    <= f3_vaddr;
      f4_block.upper_inc   <= f3_upper_inc;
      f4_block.fault_block <= f3_fault_block;
      f4_block.global_page <= f3_global;
      f4_block.fill_ok     <= f3_fill_ok;
      f4_parcels           <= f3_parcels;
      f4_info              <= f3_info;
      f4_start_plain       <= f3_start_plain;
      f4_start_skip        <= f3_start_skip;
      f4_high_inc          <= f3_high_inc;
      f4_high_dec          <= f3_high_dec;
    end
  end

  lvf_fusion u_fusion (
      .enable     (fusion),
      .skip       (f4_skip),
      .parcels    (f4_parcels),
      .info       (f4_info),
      .start_plain(f4_start_plain),
      .start_skip (f4_start_skip),
      .lanes      (f4_lanes),
      .lane_count (f4_lane_count),
      .chk        (f4_chk)
  );

  // Direct targets at every parcel. Each adds only the low bits of the block start, and picks
  // its upper bits from the start's upper bits, plus one or minus one, prepared in F3.
  logic [HIGH_W-1:0] start_high;

  assign start_high = f4_block.start_pc[VADDR_W-1:LOW_W];

  always_comb begin
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      logic [LOW_W:0] low_sum;
      logic           negative;
      low_sum = {1'b0, f4_block.start_pc[LOW_W-1:0]} + {1'b0, f4_info[p].target_offset};
      negative = f4_info[p].target_offset[LOW_W-1];
      f4_target[p][LOW_W-1:0] = low_sum[LOW_W-1:0];
      if (low_sum[LOW_W] && !negative) begin
        f4_target[p][VADDR_W-1:LOW_W] = f4_high_inc;
      end else if (!low_sum[LOW_W] && negative) begin
        f4_target[p][VADDR_W-1:LOW_W] = f4_high_dec;
      end else begin
        f4_target[p][VADDR_W-1:LOW_W] = start_high;
      end
    end
  end

endmodule
