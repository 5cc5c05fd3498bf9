# Directed micro-op cache tests
#
# Each test reads UOP_HITS and UOP_LOOKUPS over APB (lvf_tb_uop) and fails
# when the micro-op cache did not serve the blocks it is aimed at. Set
# LVF_UOP_ARGS=+uop_absent=1 to run them as plain trace checks on a build
# without the micro-op cache.

LVF_UOP_ARGS ?=

# Spills, two-line blocks, a turning branch and set conflicts, one window a pass
$(call lvf_top_test,top_uop_paths,uop_paths,1 2,+uop_window_min=5 +uop_window_warmup=2 +uop_windows_min=30 +stall_pct=10 +resolve_max=16 $(LVF_UOP_ARGS))

# The enable toggled in mid-run, so blocks switch paths at spilling boundaries
$(call lvf_top_test,top_uop_toggle,uop_paths,1 2,+uop_toggle_cycles=120 +uop_hits_min=100 +resolve_max=16 $(LVF_UOP_ARGS))

# CTRL.FUSION toggled between fills of two-line blocks with fusible pairs,
# with replays and fast resolution that flush close to the fills
$(call lvf_top_test,top_uop_fusion,uop_paths,1 2 3,+uop_fusion_cycles=60 +uop_window_min=3 +uop_window_warmup=2 +uop_windows_min=30 +replay_permille=15 +resolve_min=0 +resolve_max=3 $(LVF_UOP_ARGS))

# Resets in mid-traffic after code was rewritten, so that a line kept
# across reset would hold other code than the restored image
$(call lvf_top_test,top_uop_reset,uop_smc,1 2,+resets=3 +reset_after_ops=700 +uop_hits_min=100 +axi_stale_after_reset=1 $(LVF_UOP_ARGS))

# fence.i after stores that rewrite hot lines, in line 0 and in line 1
$(call lvf_top_test,top_uop_smc,uop_smc,1 2 5,+uop_window_min=23 +uop_windows_min=4 +axi_latency_min=20 +axi_latency_max=120 $(LVF_UOP_ARGS))

# sfence.vma by ASID right before a fetch of a remapped hot line, lines of
# two ASIDs and a global page, sfence.vma by an address in another 4 KiB
# page of a hot megapage that lost its X bit (R8, R12), and one with
# neither address nor ASID
$(call lvf_top_test,top_uop_sfence,uop_sfence,1 2,+uop_window_min=15 +uop_windows_min=9 +ptw_latency_max=40 $(LVF_UOP_ARGS))

# Redirect into a full queue with a stalled back end and the target hot
$(call lvf_top_test,top_uop_full_stall,full_queue_redirect,1,+reach=full_stall +full_queue_at=straight_run +full_queue_stall=40 +uop_hits_min=200 $(LVF_UOP_ARGS))

# A PMP change with no sfence.vma, carried by the mret redirect, against
# hot supervisor lines of the region it denies
$(call lvf_top_test,top_uop_pmp,uop_pmp,1 2,+uop_window_min=15 +uop_windows_min=4 $(LVF_UOP_ARGS))

# Parity flips in the micro-op tag and data arrays. The monitor reaches
# into the micro-op cache's macro models, so it is compiled for these tests
# alone, and left out with +uop_absent.
LVF_UOP_PARITY_LIST := $(if $(findstring uop_absent,$(LVF_UOP_ARGS)),,dv/top/tb_uop_parity.f)
define lvf_uop_parity_test
$$(call lvf_sim_test,$1,$(TOP_LISTS) $(LVF_UOP_PARITY_LIST),tb,$(TOP_MODEL),$2,+elf=$(abspath $(TOP_CASES)/uop_parity.elf) +trace=$(abspath $(TOP_CASES)/uop_parity.trace) $3)
$(foreach s,$2,$(BUILD)/tests/$1/seed$s/result): $(TOP_CASES)/uop_parity.trace
endef
$(eval $(call lvf_uop_parity_test,top_uop_parity_data,1 2,+uop_parity=data +uop_parity_flips=10 +uop_hits_min=100 $(LVF_UOP_ARGS)))
$(eval $(call lvf_uop_parity_test,top_uop_parity_tag,1 2,+uop_parity=tag +uop_parity_flips=10 +uop_hits_min=100 $(LVF_UOP_ARGS)))

# Loops of 1 to 8 blocks started from an empty micro-op cache, which must
# hit after their first passes whatever their length
$(call lvf_top_test,top_uop_loops,uop_loops,1 2 3,+uop_window_min=20 +uop_windows_min=8 +commit_full=1 $(LVF_UOP_ARGS))

# A fence.i right before a hot loop of three blocks whose branches are
# trained, so that nothing but the fence.i redirects ahead of its refill
$(call lvf_top_test,top_uop_fence_loop,uop_fence_loop,1 2,+uop_window_min=20 +uop_window_warmup=1 +uop_windows_min=8 $(LVF_UOP_ARGS))

# The hot loop's instruction cache lines evicted on every other pass while
# the micro-op cache holds them, with the prefetcher off so that every read
# is a miss. Each pass must hit at least 140 times in its 160 blocks.
$(call lvf_top_test,top_uop_evict,uop_evict,1 2,+ctrl=3FD +commit_full=1 +measure=evict +evict_measure=1 +uop_window_min=140 +uop_window_warmup=2 +uop_windows_min=8 $(LVF_UOP_ARGS))

# fence.i flushes held 0 to 3 cycles, so that some meet a fill of a two-line
# block fetched after them between its line writes, seen in the valid flops.
# The monitor reaches into the micro-op cache, so it is compiled for these
# tests alone, and left out with +uop_absent.
LVF_UOP_FILL_LIST := $(if $(findstring uop_absent,$(LVF_UOP_ARGS)),,dv/top/tb_uop_fill.f)
define lvf_uop_fill_test
$$(call lvf_sim_test,$1,$(TOP_LISTS) $(LVF_UOP_FILL_LIST),tb,$(TOP_MODEL),$3,+elf=$(abspath $(TOP_CASES)/$2.elf) +trace=$(abspath $(TOP_CASES)/$2.trace) $4)
$(foreach s,$3,$(BUILD)/tests/$1/seed$s/result): $(TOP_CASES)/$2.trace
endef
LVF_UOP_FILL_ARGS := +uop_fill_reach=1 +flush_after_delay_max=3 +commit_full=1 +uop_hits_min=200 $(LVF_UOP_ARGS)
$(eval $(call lvf_uop_fill_test,top_uop_fence_fill,uop_fence_fill,1 2,$(LVF_UOP_FILL_ARGS)))
$(eval $(call lvf_uop_fill_test,top_uop_fence_fill_late,uop_fence_fill_late,1 2,$(LVF_UOP_FILL_ARGS)))

# A second back-end redirect 2 to 6 cycles after a redirect to a hot target,
# cycle 3 being the one in which U3 decides the target, with fast
# resolution, and with the NLP and micro-BTB off so that every taken block
# is an FTB override in s2
$(call lvf_top_test,top_uop_collide,latency_cases,1 2,+ctrl=3F3 +redirect_again_permille=300 +resolve_min=0 +resolve_max=2 +commit_stall_pct=30 +uop_hits_min=1000 $(LVF_UOP_ARGS))

# Two one-op blocks 4 KiB apart in one set, filled again after every PMP
# change while they run in turn. The NLP and micro-BTB are off, so every
# taken block waits for its s2 override and the blocks complete every other
# cycle, which lets a refill of the second block meet the stray invalidation
# of the first block's line 1. The monitor reaches into the micro-op cache,
# so it is compiled for this test alone, and left out with +uop_absent.
LVF_UOP_KEY_LIST := $(if $(findstring uop_absent,$(LVF_UOP_ARGS)),,dv/top/tb_uop_key.f)
define lvf_uop_key_test
$$(call lvf_sim_test,$1,$(TOP_LISTS) $(LVF_UOP_KEY_LIST),tb,$(TOP_MODEL),$3,+elf=$(abspath $(TOP_CASES)/$2.elf) +trace=$(abspath $(TOP_CASES)/$2.trace) $4)
$(foreach s,$3,$(BUILD)/tests/$1/seed$s/result): $(TOP_CASES)/$2.trace
endef
$(eval $(call lvf_uop_key_test,top_uop_fill_key,uop_fill_key,1 2,+ctrl=3F3 +uop_key_reach=30 $(LVF_UOP_ARGS)))
