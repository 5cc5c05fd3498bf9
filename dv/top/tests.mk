# Top-level tests
#
# Each test runs one program of dv/tests/cases against lvf_top with the
# behavioral back end, L2 and walker models and the reference model. The
# program and its QEMU trace are built into $(BUILD)/top/cases first.

TOP_CASES   := $(BUILD)/top/cases
# TOP_NO_RAS=1 and TOP_NO_TAGE=1 build the testbench for a design without the
# return stack or without TAGE-SC, which skips the checks that read them
TOP_NO_RAS  ?=
TOP_NO_TAGE ?=
TOP_LISTS   := $(ELAB_LIST) $(TOP_CHECKERS) $(if $(filter 1,$(TOP_NO_RAS)),dv/top/no_ras.f) \
               $(if $(filter 1,$(TOP_NO_TAGE)),dv/top/no_tage.f) dv/top/tb.f
TOP_MODEL   := dv/model/lvf_model.c dv/model/lvf_mem.c dv/model/lvf_rvc.c dv/model/lvf_calls.c
TOP_SOURCES := $(wildcard dv/tests/cases/*)

# Registers of the block start from random values drawn from the seed
TOP_RANDOM_INIT := @random-init=lvf_top

# Build a program and its trace. A failed build leaves no trace, and the
# tests that need it fail when the model cannot load it.
$(TOP_CASES)/%.trace: $(TOP_SOURCES)
	@mkdir -p $(@D)
	-@python3 dv/tests/cases/build_case.py $* $(@D) > $(@D)/$*.build.log 2>&1 \
	  || echo "FAIL  program $* did not build ($(@D)/$*.build.log)"

# Register a top-level test
#   $(call lvf_top_test,NAME,CASE,SEEDS,PLUSARGS)
lvf_top_test = $(eval $(call lvf_top_test_rules,$(strip $1),$(strip $2),$(strip $3),$(strip $4)))

define lvf_top_test_rules
$$(call lvf_sim_test,$1,$(TOP_LISTS),tb,$(TOP_MODEL),$3,+elf=$(abspath $(TOP_CASES)/$2.elf) +trace=$(abspath $(TOP_CASES)/$2.trace) $4)
$(foreach s,$3,$(BUILD)/tests/$1/seed$s/result): $(TOP_CASES)/$2.trace
LVF_TOP_TESTS += $1
LVF_TOP_CASE_$1 := $2
LVF_TOP_SEEDS_$1 := $3
LVF_TOP_ARGS_$1 := $4
endef

# Straight-line code, loops, compressed code, calls and indirect jumps
$(call lvf_top_test,top_straight,straight,1,)
$(call lvf_top_test,top_random_init,straight,1,$(TOP_RANDOM_INIT))
$(call lvf_top_test,top_registers,straight,1,+register_test=1)
$(call lvf_top_test,top_loops,loops,1 2,+stall_pct=20 +commit_stall_pct=20 +resolve_max=24)
$(call lvf_top_test,top_rvc_dense,rvc_dense,1 2,+ctrl_toggle_permille=8 +resolve_max=16)
$(call lvf_top_test,top_calls,calls,1,+resolve_max=30 +commit_width=4)
$(call lvf_top_test,top_far_calls,far_calls,1,)
$(call lvf_top_test,top_indirect,indirect,1,+stall_pct=10)

# Every legal compressed encoding and a walk of the reserved ones, each chunk of
# the program twice so that its second pass comes from the micro-op cache, and
# again on the cache path. The build of the program fails when the trace misses
# an encoding or a reserved one does not trap as illegal. A pass of the
# chunks without control forms spans 2,749 blocks (the generator prints the
# count), so 3,000 hits need most second passes served by the micro-op cache.
$(call lvf_top_test,top_rvc_forms,rvc_forms,1,+uop_hits_min=3000 +stall_pct=10 +resolve_max=16 $(LVF_UOP_ARGS))
$(call lvf_top_test,top_rvc_forms_cache_path,rvc_forms,2,+ctrl=3FE +stall_pct=10 +resolve_max=16)
$(TOP_CASES)/rvc_forms.trace: dv/model/lvf_rvc.c dv/model/lvf_rvc_dump.c

# Random programs under backpressure, replays, L2 errors and CTRL changes
$(call lvf_top_test,top_random_1,random_1,1 2,+stall_pct=25 +commit_stall_pct=25 +replay_permille=10 +axi_arready_pct=50 +axi_latency_max=60 $(TOP_RANDOM_INIT))
$(call lvf_top_test,top_random_2,random_2,3,+replay_permille=20 +axi_error_permille=30 +ctrl_toggle_permille=4)
$(call lvf_top_test,top_random_3,random_3,4,+resolve_max=40 +commit_width=2 +axi_latency_min=1 +axi_latency_max=4)
$(call lvf_top_test,top_random_far,random_far,5,+stall_pct=10 +resolve_max=20)

# The random programs again with the micro-op cache disabled
$(call lvf_top_test,top_random_1_cache_path,random_1,6,+ctrl=3FE +stall_pct=25 +commit_stall_pct=25 +replay_permille=10 +axi_arready_pct=50 +axi_latency_max=60 $(TOP_RANDOM_INIT))
$(call lvf_top_test,top_random_2_cache_path,random_2,7,+ctrl=3FE +replay_permille=20 +axi_error_permille=30)
$(call lvf_top_test,top_random_3_cache_path,random_3,8,+ctrl=3FE +resolve_max=40 +commit_width=2 +axi_latency_min=1 +axi_latency_max=4)

# Traps, privilege changes, self-modifying code and fence.i with fills in flight
$(call lvf_top_test,top_traps,traps,1 2,+stall_pct=15 +commit_stall_pct=15)
$(call lvf_top_test,top_smc,smc,1 2,+axi_latency_min=20 +axi_latency_max=120)

# Translation, faults, PMP and address spaces
$(call lvf_top_test,top_paging,paging,1 2,+ptw_latency_max=60 +ptw_ready_pct=50 +ptw_spurious_permille=20)
$(call lvf_top_test,top_sv48,sv48,1,+ptw_latency_max=30)
$(call lvf_top_test,top_pmp,pmp,1,)
$(call lvf_top_test,top_pmp_cache_path,pmp,1,+ctrl=3FE)
$(call lvf_top_test,top_access,access,1,+axi_arready_pct=40)
$(call lvf_top_test,top_asid,asid,1 2,+ptw_latency_min=20 +ptw_latency_max=200)
$(call lvf_top_test,top_walk_faults,paging,3,+ptw_fault_permille=100 +replay_permille=5)

# Reset alone in mid-traffic, with stale L2 and walker answers after it
$(call lvf_top_test,top_reset,random_2,1,+resets=3 +reset_after_ops=400 +axi_stale_after_reset=1 +axi_latency_max=80)
$(call lvf_top_test,top_reset_paging,paging,4,+resets=2 +reset_after_ops=300 +ptw_stale_after_reset=1 +ptw_latency_max=100)

# Full queue with a held back end, and redirects racing the front end's own
$(call lvf_top_test,top_full_queue,loops,1,+full_queue_every=1500)
$(call lvf_top_test,top_full_queue_oldest,direction,1,+full_queue_every=4000 +full_queue_oldest=1 +max_cycles=600000)
$(call lvf_top_test,top_collide,random_3,1 2,+resolve_min=0 +resolve_max=2 +replay_permille=10)

# Directed cases from the second design review, each printing what it reached
$(call lvf_top_test,top_review_s1,stale_fall_through,1,+reach=stale_fall_through)
$(call lvf_top_test,top_review_s2,spill_override,1,+reach=spill_override +ctrl=3F7)
# A fetch that misses both caches waits for the micro-op cache before it walks,
# so the satp flush is held up to 30 cycles to let the walk of the old ASID start
$(call lvf_top_test,top_review_s3,walk_asid_switch,1,+reach=asid_walk +ptw_ready_pct=5 +ptw_latency_min=100 +ptw_latency_max=200 +flush_after_delay_max=30)
$(call lvf_top_test,top_review_s4,full_queue_redirect,1,+reach=full_second +full_queue_at=straight_run)
$(call lvf_top_test,top_review_s4_ifu,full_queue_redirect,1,+reach=full_ifu +full_queue_at=jump_units +full_queue_quiet=30 +full_queue_mid=1 +full_queue_second=0)
$(call lvf_top_test,top_review_s5,noncanonical_jump,1,+reach=noncanonical)

# Directed corner cases of the requirements
$(call lvf_top_test,top_split_fault,split_fault,1,+reach=split_fault +ptw_latency_max=60)
$(call lvf_top_test,top_fence_inflight,fence_inflight,1,+reach=fence_inflight +axi_data_at_request=1 +axi_latency_min=60 +axi_latency_max=200)
$(call lvf_top_test,top_full_stall,full_queue_redirect,1,+reach=full_stall +full_queue_at=straight_run +full_queue_stall=40)
$(call lvf_top_test,top_sfence_miss,sfence_miss,1,+reach=sfence_walk +ptw_ready_pct=100 +ptw_latency_min=150 +ptw_latency_max=300 +resolve_min=20 +resolve_max=40)

# Measurements against the requirements' targets
$(call lvf_top_test,top_perf_cache_aligned,bench_aligned,1,+ctrl=3FE +commit_full=1 +measure=bench +bench_min=5.0)
$(call lvf_top_test,top_perf_cache_cross8k,bench_cross8k,1,+ctrl=3FE +commit_full=1 +measure=bench +bench_min=5.0)
$(call lvf_top_test,top_perf_cache_shifted,bench_shifted,1,+ctrl=3FE +commit_full=1 +measure=bench +bench_min=5.0)
$(call lvf_top_test,top_perf_uop_aligned,bench_aligned,1,+commit_full=1 +measure=bench_uop +bench_min=7.2)
$(call lvf_top_test,top_perf_uop_cross8k,bench_cross8k,1,+commit_full=1 +measure=bench_uop +bench_min=7.2)
$(call lvf_top_test,top_latency_cache,latency,1,+ctrl=3FE +commit_full=1 +measure=latency +latency_limit=8 +latency_after_items=3000)
$(call lvf_top_test,top_latency_cache_cases,latency_cases,1,+ctrl=3FE +commit_full=1 +measure=latency +latency_limit=8 +latency_after_items=3000 +latency_cases=1)
$(call lvf_top_test,top_latency_uop,latency_misses,1 2,+commit_full=1 +measure=latency +latency_limit=5 +latency_after_items=3000 +latency_uop_hits=1 +latency_cases=1 +latency_miss_limit=8 +latency_miss_min=200)
$(call lvf_top_test,top_direction,direction,1,+measure=direction +mispredict_limit=2.0 +warmup_items=20000 +max_cycles=600000)
$(call lvf_top_test,top_direction_patterns,patterns,1,+measure=direction +direction_labels=pattern:correlated:nested +mispredict_limit=2.0 +warmup_items=20000 +max_cycles=600000)
$(call lvf_top_test,top_direction_delays,direction,1 2,+measure=direction +mispredict_limit=2.0 +warmup_items=20000 +resolve_min=1 +resolve_max=40 +replay_permille=10 +max_cycles=900000)
$(call lvf_top_test,top_direction_local_off,direction,1,+ctrl=1FF +measure=direction +mispredict_min=2.0 +warmup_items=20000 +max_cycles=600000)

# Units that are not built yet, for example TOP_ABSENT="perf pf uop". Their
# tests then skip the checks of that unit, and they fail without it. The
# counters that pf (memory-side events) and uop feed must then read 0.
TOP_ABSENT ?=
TOP_PERF_ARGS := +perf_check=1 $(if $(filter perf,$(TOP_ABSENT)),+perf_absent=1) \
                 $(if $(filter pf,$(TOP_ABSENT)),+perf_mem_absent=1) $(if $(filter uop,$(TOP_ABSENT)),+perf_uop_absent=1)

# Performance counters against the counts the testbench makes at the ports
$(call lvf_top_test,top_perf_counters,random_2,1 2,$(TOP_PERF_ARGS) +ctrl=3FE +stall_pct=20 +replay_permille=10 +perf_interval=200)
$(call lvf_top_test,top_perf_counters_paging,paging,1,$(TOP_PERF_ARGS) +ptw_latency_max=60 +ptw_ready_pct=50 +perf_interval=150)
$(call lvf_top_test,top_perf_counters_reset,random_1,1,$(TOP_PERF_ARGS) +perf_resets=2 +axi_stale_after_reset=1 +axi_latency_max=80 +perf_interval=200)
$(call lvf_top_test,top_perf_counters_prefetch_off,straight,1,$(TOP_PERF_ARGS) +ctrl=3FD +perf_interval=100)
$(call lvf_top_test,top_perf_counters_presets,random_3,3,$(TOP_PERF_ARGS) +perf_presets_first=1 +stall_pct=10 +perf_interval=100)

# Prefetcher: cold code measured off and on, races, the MSHR reserve, walks
# cut by sfence.vma or faulting, enable toggles and resets
TOP_PF_ARGS := $(if $(filter pf,$(TOP_ABSENT)),+pf_absent=1)
TOP_PF_SLOW_L2 := +axi_latency_min=120 +axi_latency_max=200 +axi_arready_pct=100
$(call lvf_top_test,top_pf_cold,pf_cold,1,$(TOP_PF_ARGS) +pf_measure=1 +ctrl=3FC +pf_passes_on=10100 +commit_full=1 +axi_latency_min=40 +axi_latency_max=40 +axi_arready_pct=100)
$(call lvf_top_test,top_pf_race,pf_cold,1 2,$(TOP_PF_ARGS) +pf_reach=race $(TOP_PF_SLOW_L2))
$(call lvf_top_test,top_pf_reserve,pf_cold,3,$(TOP_PF_ARGS) +pf_reach=reserve +pf_hold_every=3000 +pf_hold_cycles=300 $(TOP_PF_SLOW_L2) +commit_full=1)
$(call lvf_top_test,top_pf_reset,pf_cold,4,$(TOP_PF_ARGS) +pf_reach=reset +resets=4 +reset_after_ops=1500 +axi_stale_after_reset=1 $(TOP_PF_SLOW_L2))
$(call lvf_top_test,top_pf_sfence,pf_sfence,1 2,$(TOP_PF_ARGS) +pf_reach=sfence_walk +ptw_ready_pct=100 +ptw_latency_min=300 +ptw_latency_max=500 +resolve_min=20 +resolve_max=40)
$(call lvf_top_test,top_pf_walk_fault,pf_walk_fault,1 2,$(TOP_PF_ARGS) +pf_reach=walk_fault +ptw_prefetch_fault_permille=500 +ptw_ready_pct=100 +ptw_latency_min=100 +ptw_latency_max=200)
$(call lvf_top_test,top_pf_walk_fault_paging,paging,5,$(TOP_PF_ARGS) +pf_reach=injected_fault +ptw_prefetch_fault_permille=1000 +ptw_latency_max=60)
$(call lvf_top_test,top_pf_toggle,random_1,3,$(TOP_PF_ARGS) $(TOP_PERF_ARGS) +pf_reach=toggle +prefetch_toggle=60 +perf_interval=80 +axi_latency_max=80 +axi_arready_pct=100)

# Reference model checks that need no simulator
.PHONY: test-model
test-model: $(BUILD)/top/model/result
	@$(SUMMARY) "model" $(KNOWN_ISSUES) $^
$(BUILD)/top/model/result: FORCE
	@mkdir -p $(@D)
	@$(RUN_CHECK) model-rvc-expander $(@D) $(CHECK_TIMEOUT) python3 dv/model/check_rvc.py $(@D)
LVF_TEST_RESULTS += $(BUILD)/top/model/result

# Rewritten jump and branch targets that the FTB still predicts after fence.i
$(call lvf_top_test,top_stale_target,stale_target,1 2,+stall_pct=10 +resolve_max=20)

# Stale taken offsets and fall-throughs that end a block inside a fused pair,
# which must end after the pair with the pair fused
$(call lvf_top_test,top_pair_end,pair_end,1 2,+reach=pair_end +stall_pct=10 +resolve_max=20)

# A loop whose two random branches, once both taken, push its far call pair
# out of the block's FTB entry, so that passes with both branches not taken
# end the block before the pair, with few cut ends
$(call lvf_top_test,top_pair_block_end,pair_loop,1 2,+reach=pair_block_end +reach_min=10 +cut_end_permille=5)

# FTB entries that end a block at the jalr of a fused auipc/jalr pair, from a
# call evicted by a branch taken for the first time ahead of it and from a
# stale entry after fence.i. Each must be cut after the pair.
$(call lvf_top_test,top_pair_split_end,pair_split,1 2,+reach=pair_split +reach_min=24 +stall_pct=10 +resolve_max=20)

# Parity errors flipped into the instruction cache arrays, and a run without flips
$(call lvf_top_test,top_parity_data,parity,1 2,+ctrl=3FE +parity_inject=data +parity_count=14 +stall_pct=20 +commit_stall_pct=10)
$(call lvf_top_test,top_parity_tag,parity,1 2,+ctrl=3FE +parity_inject=tag +parity_count=14 +axi_arready_pct=50 +axi_latency_max=80)
$(call lvf_top_test,top_parity_data_parity,parity,1,+ctrl=3FE +parity_inject=data_parity +parity_count=14)
$(call lvf_top_test,top_parity_clean,parity,1,+ctrl=3FE +parity_inject=none)

# Directed micro-op cache tests
include dv/top/tests_uop.mk

# Return stack: calls of every kind within 32, chains deeper than 32, a return
# past saved frames, a full speculative stack with commit held (R9), and the
# enable written in mid-run. The committed stack is checked in every test.
$(call lvf_top_test,top_ras_calls,ras_calls,1 2,+measure=returns +warmup_items=8000 +reach=ras_paths +resolve_max=20 +replay_permille=3)
$(call lvf_top_test,top_ras_fused,ras_calls,4,+ctrl=3BF +measure=returns +warmup_items=8000 +reach=ras_fused +resolve_max=20)
$(call lvf_top_test,top_ras_deep,ras_deep,1,+measure=ras_chain +warmup_items=1500 +reach=ras_return +replay_permille=5 +resolve_max=20)
$(call lvf_top_test,top_ras_r9,ras_deep,1,+measure=ras_chain +warmup_items=1500 +reach=ras_full +full_queue_at=chain_start)
$(call lvf_top_test,top_ras_ctrl,ras_calls,3,+ctrl_toggle_permille=6 +resolve_max=20 +stall_pct=10)

# Indirect targets more than 8 MiB apart, with ITTAGE on and off
$(call lvf_top_test,top_ittage,indirect_far,1,+measure=indirect +warmup_items=3000 +indirect_max=10)
$(call lvf_top_test,top_ittage_off,indirect_far,1,+ctrl=3BF +measure=indirect +warmup_items=3000 +indirect_min=50)
$(call lvf_top_test,top_ittage_long,ittage_long,1,+measure=indirect_long +warmup_items=6000 +indirect_max=5)
$(call lvf_top_test,top_ittage_long_off,ittage_long,1,+ctrl=3BF +measure=indirect_long +warmup_items=6000 +indirect_min=50)

# Redirects racing the front end's own with TAGE-SC overriding at s3
$(call lvf_top_test,top_collide_tage,direction,1,+resolve_min=0 +resolve_max=2 +replay_permille=10 +max_cycles=900000)
$(call lvf_top_test,top_collide_calls,random_2,5 6,+resolve_min=0 +resolve_max=2 +replay_permille=10)

# The local history unit checked in place against its reference model, with
# every restart and packet matched to a lookup of its block. These need a
# design with lvf_local.
define lvf_top_local_test_rules
$$(call lvf_sim_test,$1,$(TOP_LISTS) dv/top/local_monitor.f,tb,$(TOP_MODEL) dv/tage/lvf_local_ref.c,$3,+elf=$(abspath $(TOP_CASES)/$2.elf) +trace=$(abspath $(TOP_CASES)/$2.trace) $4)
$(foreach s,$3,$(BUILD)/tests/$1/seed$s/result): $(TOP_CASES)/$2.trace
LVF_TOP_TESTS += $1
LVF_TOP_CASE_$1 := $2
LVF_TOP_SEEDS_$1 := $3
LVF_TOP_ARGS_$1 := $4
endef
lvf_top_local_test = $(eval $(call lvf_top_local_test_rules,$(strip $1),$(strip $2),$(strip $3),$(strip $4)))

$(call lvf_top_local_test,top_local_direction,direction,1,+resolve_min=0 +resolve_max=30 +replay_permille=10 +max_cycles=900000)
$(call lvf_top_local_test,top_local_patterns,patterns,1,+resolve_max=20 +replay_permille=5 +stall_pct=10)
$(call lvf_top_local_test,top_local_random,random_1,1 2,+stall_pct=20 +commit_stall_pct=20 +replay_permille=10 +ctrl_toggle_permille=4)
$(call lvf_top_local_test,top_local_full_queue,loops,1,+full_queue_every=1500 +resolve_max=20)
# Branches removed from slot 0 or learned ahead of slot 0 by code rewritten
# after fence.i, so that restarts find the block's branches in other slots
$(call lvf_top_local_test,top_local_slots,local_slots,1 2,+local_reach=moved +resolve_max=20 +replay_permille=5)
# False hits of fused pairs after a stale jal, which restart blocks with slot 0
# empty and slot 1 ahead of the resolved offset
$(call lvf_top_local_test,top_local_pair_end,pair_end,1,+reach=pair_end +local_reach=slot1 +stall_pct=10 +resolve_max=20)

# A cold jump chain whose every jump is found by the check stage, with windows
# that cross a line and fills from a slow L2 around the IFU redirects. The
# monitor, bound to the IFU's memory-side port, fails on any back-end flush or
# IFU redirect whose target fetch is not taken in the redirect cycle. Each of
# the 2,048 segments starts 44 bytes into its line, so it needs as many IFU
# redirect targets taken and crossing a line, half of them answered late as
# after a fill, and at least one back-end flush.
define lvf_top_hold_test_rules
$$(call lvf_sim_test,$1,$(TOP_LISTS) dv/top/fetch_hold_monitor.f,tb,$(TOP_MODEL),$3,+elf=$(abspath $(TOP_CASES)/$2.elf) +trace=$(abspath $(TOP_CASES)/$2.trace) $4)
$(foreach s,$3,$(BUILD)/tests/$1/seed$s/result): $(TOP_CASES)/$2.trace
endef
$(eval $(call lvf_top_hold_test_rules,top_fetch_hold,hold_chain,1 2,+hold_ifu_min=2048 +hold_backend_min=1 +hold_cross_min=2048 +hold_fill_min=1024 +axi_latency_min=4 +axi_latency_max=40 +stall_pct=20))

# A one-block loop closed by a taken branch, with commit held until the queue
# fills. With CTRL.LOCAL clear the BPU must predict until 63 entries are live.
$(call lvf_top_test,top_local_off_full,loop_full,1 2,+ctrl=1FF +stall_pct=10 +reach=loop_full +full_queue_every=2500 +full_queue_loop=spin)
# With CTRL.LOCAL set, s1 stops at 45 outcomes of the loop's branch in flight
$(call lvf_top_test,top_local_on_full,loop_full,1,+reach=loop_full +loop_live_min=45 +loop_live_max=46 +full_queue_every=2500 +full_queue_loop=spin)

# The same jump chain with a probe bound to the block, which follows every IFU
# redirect from the check stage's decision to the BPU's restart and to the
# target's first op at the delivery port, on both fetch paths
define lvf_top_probe_test_rules
$$(call lvf_sim_test,$1,$(TOP_LISTS) dv/top/ifu_redirect_probe.f,tb,$(TOP_MODEL),$3,+elf=$(abspath $(TOP_CASES)/$2.elf) +trace=$(abspath $(TOP_CASES)/$2.trace) $4)
$(foreach s,$3,$(BUILD)/tests/$1/seed$s/result): $(TOP_CASES)/$2.trace
endef
$(eval $(call lvf_top_probe_test_rules,top_ifu_redirect_timing,hold_chain,1,))
$(eval $(call lvf_top_probe_test_rules,top_ifu_redirect_timing_cache_path,hold_chain,1,+ctrl=3FE))
