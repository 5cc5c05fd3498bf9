// IFU redirect timing

module lvf_tb_ifu_redirect
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   decide,
    input ftq_ptr_t                               decide_ptr,
    input vaddr_t                                 decide_target,
    input logic                                   be_flush,
    input bpu_restart_t                           restart,
    input logic         [DELIVER_LANES-1:0]       dlv_valid,
    input logic         [DELIVER_LANES-1:0][63:0] dlv_pc,
    input logic         [DELIVER_LANES-1:0][ 6:0] dlv_ftq_ptr
);

  localparam int BINS = 16;

  typedef struct {
    ftq_ptr_t ptr;
    vaddr_t   target;
    longint   age;
    bit       restart_seen;
    bit       op_seen;
  } follow_t;

  // Redirects being followed, oldest first. A jump chain decides the next one before the
  // target's first op reaches the port.
  follow_t follows[$];

  longint decided = 0;
  longint cut = 0;
  longint restarts = 0;
  longint ops = 0;
  longint restart_sum = 0;
  longint op_sum = 0;
  longint restart_min = -1;
  longint restart_max = 0;
  longint op_min = -1;
  longint op_max = 0;
  longint restart_bins[BINS];
  longint op_bins[BINS];

  function automatic int bin(longint cycles);
    return cycles >= BINS ? BINS - 1 : int'(cycles);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      follows.delete();
    end else begin
      // Follow each redirect until both its restart and its first op are seen
      foreach (follows[i]) begin
        follows[i].age++;
        if (!follows[i].restart_seen && restart.valid && !restart.backend &&
            restart.ptr == follows[i].ptr) begin
          follows[i].restart_seen = 1;
          restarts++;
          restart_sum += follows[i].age;
          if (restart_min < 0 || follows[i].age < restart_min) restart_min = follows[i].age;
          if (follows[i].age > restart_max) restart_max = follows[i].age;
          restart_bins[bin(follows[i].age)]++;
        end
        for (int lane = 0; lane < DELIVER_LANES; lane++) begin
          if (!follows[i].op_seen && dlv_valid[lane] && dlv_ftq_ptr[lane] == ftq_ptr_inc(
                  follows[i].ptr
              ) && dlv_pc[lane][VADDR_W-1:0] == follows[i].target) begin
            follows[i].op_seen = 1;
            ops++;
            op_sum += follows[i].age;
            if (op_min < 0 || follows[i].age < op_min) op_min = follows[i].age;
            if (follows[i].age > op_max) op_max = follows[i].age;
            op_bins[bin(follows[i].age)]++;
          end
        end
      end
      while (follows.size() > 0 && follows[0].restart_seen && follows[0].op_seen) begin
        void'(follows.pop_front());
      end

      // A back-end flush ends every redirect being followed
      if (be_flush) begin
        cut += follows.size();
        follows.delete();
      end
      if (decide && !be_flush) begin
        follow_t follow;
        follow.ptr = decide_ptr;
        follow.target = decide_target;
        follow.age = 0;
        follow.restart_seen = 0;
        follow.op_seen = 0;
        follows.push_back(follow);
        decided++;
        if (decided % 500 == 0) begin
          $display("ifu_redirect: %0d decided, %0d restarts and %0d target ops seen", decided,
                   restarts, ops);
        end
      end
    end
  end

  final begin
    string restart_text;
    string op_text;
    restart_text = "";
    op_text = "";
    for (int b = 0; b < BINS; b++) begin
      if (restart_bins[b] != 0)
        restart_text = {restart_text, $sformatf(" %0d:%0d", b, restart_bins[b])};
      if (op_bins[b] != 0) op_text = {op_text, $sformatf(" %0d:%0d", b, op_bins[b])};
    end
    $display("ifu_redirect: %0d decided by the check stage, %0d cut by a back-end flush", decided,
             cut);
    $display("ifu_redirect: BPU restart in %0d, cycles %0d to %0d, mean %0.2f, by cycles%s",
             restarts, restart_min, restart_max, restarts ? real'(restart_sum) / restarts : 0.0,
             restart_text);
    $display(
        "ifu_redirect: first target op at the port in %0d, cycles %0d to %0d, mean %0.2f, by cycles%s",
        ops, op_min, op_max, ops ? real'(op_sum) / ops : 0.0, op_text);
    if (decided == 0) $error("ifu_redirect: no IFU redirect was decided");
    foreach (follows[i]) begin
      if (!follows[i].restart_seen && follows[i].age > BINS)
        $error("ifu_redirect: the IFU redirect of entry %0d restarted no BPU", follows[i].ptr);
    end
    if (ops == 0) $error("ifu_redirect: no target op reached the port");
  end

endmodule

bind lvf_top lvf_tb_ifu_redirect u_tb_ifu_redirect (
    .clk          (clk),
    .rst_n        (rst_n),
    .decide       (u_ifu.f5_done && !u_ifu.be_flush && u_ifu.check_redirect),
    .decide_ptr   (u_ifu.f5_block.ptr),
    .decide_target(u_ifu.check_target),
    .be_flush     (u_ifu.be_flush),
    .restart      (bpu_ftq.restart),
    .dlv_valid    (dlv_valid),
    .dlv_pc       (dlv_pc),
    .dlv_ftq_ptr  (dlv_ftq_ptr)
);
