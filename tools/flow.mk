# Tool commands
#
# The only place that names the simulator, synthesis and router tools and
# holds their options. The Makefile and the scripts outside tools/ use these
# variables alone.

# Simulation (Poppy)
SIM             ?= poppy
SIM_TEST        := tools/sim_test.sh
SIM_TIMEOUT     ?= 900

# Lint (Verilator and slang)
VERILATOR       ?= verilator
SLANG           ?= slang
#   slang passes its warnings with exit 0, so -Werror makes them fail the build
LINT_VERILATOR   = $(VERILATOR) --lint-only -Wall $(LINT_VERILATOR_WAIVERS)
LINT_SLANG       = $(SLANG) -q -Wextra -Werror --error-limit=50 $(LINT_SLANG_WAIVERS)

# Lint waivers that hold for every build, each with its reason
#   useless-cast: a cast that generic code needs for some parameter values is
#   a no-op for others, for example in the RAM wrappers and width-generic
#   package functions
LINT_VERILATOR_WAIVERS :=
LINT_SLANG_WAIVERS     := -Wno-useless-cast

# Elaboration check (gatesyn lint)
#   --rules chip refuses undriven and multiply driven nets and logic loops,
#   --no-latches refuses latches. The macro models are read as trusted
#   sources and kept as black boxes, so only their pins are checked.
GATESYN         ?= gatesyn
ELAB_LINT        = $(GATESYN) lint --rules chip --no-latches
ELAB_BLACKBOX    = $(foreach m,$(ELAB_MACROS),--ours $m --blackbox $(basename $(notdir $m)))
