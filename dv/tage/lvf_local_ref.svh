// Local history reference model calls

  localparam int unsigned LOCAL_REF_PTR_BITS = 192;
  localparam int unsigned LOCAL_REF_META_BITS = 68;

  import "DPI-C" function void lvf_local_ref_power_up();
  import "DPI-C" function void lvf_local_ref_cycle(
    input  int                               rst_n,
    input  int                               cfg_local,
    input  int                               cfg_hist,
    input  int                               s2_block,
    input  longint                           s2_pc,
    input  int                               s2_ftb_hit,
    input  bit     [                   15:0] s2_slots,
    input  int                               s2_dir,
    input  int                               s3_tsc_taken,
    input  int                               s3_override,
    input  int                               restart_valid,
    input  bit     [ LOCAL_REF_PTR_BITS-1:0] restart_ptr,
    input  longint                           restart_start_pc,
    input  bit     [                   15:0] restart_slots,
    input  int                               restart_cfi_valid,
    input  int                               restart_cfi_offset,
    input  int                               restart_cfi_taken,
    input  int                               restart_cfi_kind,
    input  longint                           restart_cfi_pc,
    input  int                               train_valid,
    input  longint                           train_pc,
    input  int                               train_offsets,
    input  int                               train_br_valid,
    input  int                               train_br_taken,
    input  bit     [ LOCAL_REF_PTR_BITS-1:0] train_ptr,
    input  bit     [LOCAL_REF_META_BITS-1:0] train_meta,
    output bit     [ LOCAL_REF_PTR_BITS-1:0] out_s1_ptr,
    output int                               out_full,
    output int                               out_s3_valid,
    output int                               out_s3_taken,
    output bit     [LOCAL_REF_META_BITS-1:0] out_s3_meta
  );
  import "DPI-C" function int lvf_local_ref_errors();
  import "DPI-C" function string lvf_local_ref_message();
  import "DPI-C" function longint lvf_local_ref_coverage(input int event_id);
