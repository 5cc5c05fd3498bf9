// Memory-side cover points

module lvf_cover_mem (
    input logic clk,
    input logic rst_n,

    // Cache arrays and MSHRs
    input logic tag_parity,
    input logic data_parity,
    input logic all_busy,
    input logic any_busy,

    // Back-end redirect
    input logic fence,
    input logic sfence,
    input logic sfence_asid,
    input logic prefetch_walk
);

  default clocking @(posedge clk);
  endclocking

  // Parity errors of each cache array
  icache_tag_parity :
  cover property (rst_n && tag_parity);
  icache_data_parity :
  cover property (rst_n && data_parity);

  // Every MSHR busy
  mshr_all_busy :
  cover property (rst_n && all_busy);

  // fence.i, alone and with a fill of the old code in flight
  fence_i :
  cover property (rst_n && fence);
  fence_i_fill_in_flight :
  cover property (rst_n && fence && any_busy);

  // sfence.vma by ASID while a prefetch waits for its walk
  sfence_asid_prefetch_walk :
  cover property (rst_n && sfence && sfence_asid && prefetch_walk);

endmodule
