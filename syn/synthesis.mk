# Synthesis settings

SYN_SDC := syn/constraints.sdc

# Constraints of one top
# Every top keeps the block's uniform port budgets. The generated port delays
# in syn/layout count from a flip-flop's clock, which only layout builds.
syn_sdc = $(SYN_SDC)

# Reset input of every top
SYN_RESET := rst_n

# Unit tops
SYN_UNITS := lvf_bpu lvf_ftq lvf_commit lvf_regs lvf_fetch_mem lvf_ifu lvf_ibuf lvf_uop_cache

# Parts of the BPU, which is laid out part by part. The core holds every
# part of the BPU but the three large predictors.
SYN_PARTS := lvf_bpu_core lvf_tage_sc lvf_ftb lvf_ittage

# Paths between kept units that the run with the units kept reports apart:
# a name, the start cells (none for every start) and the end cells. IFU to
# FTQ, FTQ to IFU and micro-op cache, BPU to the F5 registers, and BPU to the
# IFU by any way, the FTQ's flush included.
SYN_BPU_CELLS := u_bpu/* u_bpu/u_ftb/* u_bpu/u_ittage/* u_bpu/u_tage_sc/*
SYN_IFU_CELLS := u_ifu/* u_ifu/u_uop_cache/*
SYN_KEPT_BOUNDARY := {ifu_to_ftq {$(SYN_IFU_CELLS)} {u_ftq/*}} \
                     {ftq_to_ifu {u_ftq/*} {$(SYN_IFU_CELLS)}} \
                     {bpu_to_f5 {$(SYN_BPU_CELLS)} {u_ifu/f5_*}} \
                     {bpu_to_ifu {$(SYN_BPU_CELLS)} {$(SYN_IFU_CELLS)}}

# Tops at reduced size, which are laid out in place of their full-size units
# The full FTQ is far past the size of one router run, so its layout top holds
# 8 of its 64 entries. Every entry has the same logic, but the read
# multiplexers and index decoders are three levels shallower than at full size.
SYN_REDUCED := lvf_ftq_8
SYN_MODULE_lvf_ftq_8     := lvf_ftq
SYN_PARAMETERS_lvf_ftq_8 := ENTRIES=8

# File lists each top reads
# The FTQ and commit unit store predictor state, so they read the BPU list
# for its package. Modules that a top does not instantiate are not built.
SYN_LISTS_lvf_top       ?= rtl/lvf_top.f
SYN_LISTS_lvf_bpu       ?= rtl/common/common.f rtl/bpu/bpu.f
SYN_LISTS_lvf_ftq       ?= rtl/common/common.f rtl/bpu/bpu.f rtl/ftq/ftq.f
SYN_LISTS_lvf_ftq_8     ?= $(SYN_LISTS_lvf_ftq)
SYN_LISTS_lvf_commit    ?= rtl/common/common.f rtl/bpu/bpu.f rtl/commit/commit.f
SYN_LISTS_lvf_regs      ?= rtl/common/common.f rtl/regs/regs.f
SYN_LISTS_lvf_fetch_mem ?= rtl/common/common.f rtl/mem/mem.f
SYN_LISTS_lvf_ifu       ?= rtl/common/common.f rtl/ifu/ifu.f
SYN_LISTS_lvf_ibuf      ?= rtl/common/common.f rtl/ifu/ifu.f
SYN_LISTS_lvf_uop_cache ?= rtl/common/common.f rtl/ifu/ifu.f
SYN_LISTS_lvf_bpu_core  ?= rtl/common/common.f rtl/bpu/bpu.f
SYN_LISTS_lvf_tage_sc   ?= rtl/common/common.f rtl/bpu/bpu.f
SYN_LISTS_lvf_ftb       ?= rtl/common/common.f rtl/bpu/bpu.f
SYN_LISTS_lvf_ittage    ?= rtl/common/common.f rtl/bpu/bpu.f

# ASAP7 platform of the layout flow
SYN_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR   = $(SYN_PLATFORM)/lib/NLDM

# Standard cells, RVT, slow corner
SYN_CELL_LIBS = $(addprefix $(SYN_LIB_DIR)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)

# RAM macros that the RAM wrappers place
# They are read after the cells, because the first library sets the time unit
# (picoseconds for the cells, nanoseconds for the macros). The platform has one
# timing model for each macro, and it serves every corner.
SYN_MACROS = \
  fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_128x64 fakeram7_64x21 fakeram7_64x25 \
  fakeram7_64x28 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
SYN_MACRO_LIBS = $(SYN_MACROS:%=$(SYN_LIB_DIR)/%.lib)

# Technology, cell and macro views for the wire estimate
SYN_LEFS = $(SYN_PLATFORM)/lef/asap7_tech_1x_201209.lef \
  $(SYN_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(SYN_MACROS:%=$(SYN_PLATFORM)/lef/%.lef)
SYN_WIRE_RC = $(SYN_PLATFORM)/setRC.tcl

# Largest array built from flops, the same limit as in the layout flow
SYN_MEMORY_MAX_BITS ?= 4096

# Cells the platform keeps out of designs
SYN_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
