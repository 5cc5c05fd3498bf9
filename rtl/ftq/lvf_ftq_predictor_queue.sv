// FTQ predictor entries and meta

module lvf_ftq_predictor_queue
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
#(
    parameter int unsigned ENTRIES = 64
) (
    input logic clk,
    input logic rst_n,

    // FTB entry write, from s3 or s2
    input logic                       ftb_write,
    input logic       [FTQ_IDX_W-1:0] ftb_write_idx,
    input ftb_entry_t                 ftb_write_entry,

    // Meta write, from s3
    input logic                      meta_write,
    input logic      [FTQ_IDX_W-1:0] meta_write_idx,
    input bpu_meta_t                 meta_write_data,

    // Head read, addressed with the next commit_ptr
    input  logic       [FTQ_IDX_W-1:0] head_next_idx,
    output ftb_entry_t                 head_ftb_entry,
    output bpu_meta_t                  head_meta,
    output logic                       head_fresh
);

  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned FTB_W = $bits(ftb_entry_t);
  localparam int unsigned META_W = $bits(bpu_meta_t);

  logic [ FTB_W-1:0] ftb_rdata;
  logic [META_W-1:0] meta_rdata;

  // FTB entries as predicted
  lvf_sram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(FTB_W)
  ) u_ftb_ram (
      .clk  (clk),
      .ren  (1'b1),
      .raddr(head_next_idx[IDX_W-1:0]),
      .rdata(ftb_rdata),
      .wen  (ftb_write),
      .waddr(ftb_write_idx[IDX_W-1:0]),
      .wdata(ftb_write_entry),
      .wmask('1)
  );

  // Predictor meta
  lvf_sram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(META_W)
  ) u_meta_ram (
      .clk  (clk),
      .ren  (1'b1),
      .raddr(head_next_idx[IDX_W-1:0]),
      .rdata(meta_rdata),
      .wen  (meta_write),
      .waddr(meta_write_idx[IDX_W-1:0]),
      .wdata(meta_write_data),
      .wmask('1)
  );

  assign head_ftb_entry = ftb_rdata;
  assign head_meta      = meta_rdata;

  // Hold the head back one cycle after a write to the slot being read,
  // because the read in that cycle may return the old data.
  logic ftb_hazard;
  logic meta_hazard;

  assign ftb_hazard  = ftb_write && ftb_write_idx[IDX_W-1:0] == head_next_idx[IDX_W-1:0];
  assign meta_hazard = meta_write && meta_write_idx[IDX_W-1:0] == head_next_idx[IDX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_fresh <= 1'b0;
    end else begin
      head_fresh <= !ftb_hazard && !meta_hazard;
    end
  end

endmodule
