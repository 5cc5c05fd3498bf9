// IFU to memory side (ITLB, PMP, instruction cache)

interface lvf_fetch_mem_if;

  import lvf_pkg::*;

  // Window request at F0
  logic                         req_valid;
  logic                         req_ready;
  ftq_ptr_t                     req_ptr;
  vaddr_t                       req_vaddr;
  logic                         req_lookup;

  // Window response at the end of F2, in request order
  logic                         resp_valid;
  logic                         resp_ready;
  ftq_ptr_t                     resp_ptr;
  vaddr_t                       resp_vaddr;
  logic       [WINDOW_BITS-1:0] resp_data;
  logic       [            1:0] resp_exc_valid;
  exc_cause_e [            1:0] resp_exc_cause;
  logic                         resp_global;

  // Kill of requests not yet answered
  logic                         kill_valid;
  logic                         kill_all;
  ftq_ptr_t                     kill_ptr;

  // Micro-op cache decision of a looked-up block
  logic                         uop_valid;
  ftq_ptr_t                     uop_ptr;
  logic                         uop_hit;
  logic                         uop_miss_valid;
  ftq_ptr_t                     uop_miss_ptr;

  modport ifu(
      output req_valid,
      input req_ready,
      output req_ptr,
      output req_vaddr,
      output req_lookup,
      input resp_valid,
      output resp_ready,
      input resp_ptr,
      input resp_vaddr,
      input resp_data,
      input resp_exc_valid,
      input resp_exc_cause,
      input resp_global,
      output kill_valid,
      output kill_all,
      output kill_ptr,
      output uop_valid,
      output uop_ptr,
      output uop_hit,
      output uop_miss_valid,
      output uop_miss_ptr
  );

  modport mem(
      input req_valid,
      output req_ready,
      input req_ptr,
      input req_vaddr,
      input req_lookup,
      output resp_valid,
      input resp_ready,
      output resp_ptr,
      output resp_vaddr,
      output resp_data,
      output resp_exc_valid,
      output resp_exc_cause,
      output resp_global,
      input kill_valid,
      input kill_all,
      input kill_ptr,
      input uop_valid,
      input uop_ptr,
      input uop_hit,
      input uop_miss_valid,
      input uop_miss_ptr
  );

endinterface
