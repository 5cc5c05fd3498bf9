# Directed micro-op cache tests
#
# Each test reads UOP_HITS and UOP_LOOKUPS over APB (lvf_tb_uop) and fails
# when the micro-op cache did not serve the blocks it is aimed at. Set
# LVF_UOP_ARGS=+uop_absent=1 to run them as plain trace checks on a build
# without the micro-op cache.

LVF_UOP_ARGS ?=

# Spills, two-line blocks, a turning branch and set conflicts, one window a pass
$(call lvf_top_test,top_uop_paths,uop_paths,1 2,+uop_window_min=8 +uop_window_warmup=2 +stall_pct=10 +resolve_max=16 $(LVF_UOP_ARGS))
