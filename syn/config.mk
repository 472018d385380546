# =============================================================================
# config.mk : OpenROAD flow settings for Menominee-GNSS on IHP SG13G2
# =============================================================================
#
# Run through the top Makefile (make synth, make pnr), which sets MNM_ROOT,
# TOP and TOP_F. TOP names the block (mnm_top) or one unit of it, and the
# sources of a unit are the part of the block file list that it needs.

MNM_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
TOP      ?= mnm_top
TOP_F    ?= $(MNM_ROOT)/rtl/mnm_top.f

export DESIGN_NAME     = $(TOP)
export DESIGN_NICKNAME = menominee
export PLATFORM        = ihp-sg13g2

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
# Every file that the synthesis view of the top needs
export VERILOG_FILES = $(addprefix $(MNM_ROOT)/,$(shell cd $(MNM_ROOT) && \
  slang -q -D SYNTHESIS --top $(TOP) -F $(TOP_F) --parse-only --Mmodule /dev/stdout --depfile-trim \
  2>/dev/null | grep '\.sv$$'))
ifeq ($(strip $(VERILOG_FILES)),)
  $(error config.mk: no sources found for $(TOP) in $(TOP_F))
endif
export SDC_FILE = $(MNM_ROOT)/syn/constraint.sdc

# The correlator is laid out alone at 16 of its 256 lanes, because the whole
# array is about 200,000 cells and a layout is limited to 40,000
ifeq ($(TOP),mnm_acqcorr)
  export VERILOG_TOP_PARAMS = LANES 16
endif

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
# The platform reads the period from the SDC by pattern, which finds a
# variable there, so the ABC period is given directly
export ABC_CLOCK_PERIOD_IN_PS = 12219
export SYNTH_SLANG_ARGS   = --unroll-limit 1000000

# ABC buffers and sizes against the Liberty wire-load model that the library
# selects by the area of the module being mapped. For the flat block that is
# the 500k model, about 0.4 pF on a net of fanout one, and ABC put a buffer on
# nearly every net. Modules above the size below (in NAND2 equivalents) are
# therefore mapped on their own, so that every module gets the model of its
# own size. A lane is estimated at 499, so the limit must stay well below it.
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 300

# -----------------------------------------------------------------------------
# SRAM macros
# -----------------------------------------------------------------------------
SRAM_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = RM_IHPSG13_1P_1024x32_c2_bm_bist RM_IHPSG13_1P_512x32_c2_bm_bist \
              RM_IHPSG13_2P_256x32_c2_bm_bist RM_IHPSG13_2P_512x32_c2_bm_bist \
              RM_IHPSG13_2P_1024x32_c2_bm_bist

export ADDITIONAL_LEFS       = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS        = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS  = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS   = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS  = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export PDN_TCL               = $(MNM_ROOT)/syn/pdn.tcl

# -----------------------------------------------------------------------------
# Floorplan and timing
# -----------------------------------------------------------------------------
export CORNERS           = slow fast
export CORE_UTILIZATION  = 35

# mnm_host holds two ring RAMs of about 700 um each. At 35 % its core is
# 1,333 um wide, too narrow for both in one row with a halo between them
# (syn/host_floorplan.tcl).
ifeq ($(TOP),mnm_host)
  export CORE_UTILIZATION = 20
endif

# The platform's core ring reaches to 1 um of the die edge with its default
# margin, and the Metal3 pins placed there broke spacing to the ring's via
# stacks. The detailed router could not mend that and ran all its
# iterations, so the margin is widened.
export CORE_MARGIN       = 25

# The SRAM macros block Metal2 to Metal4, so no vertical route could cross
# one, and global routing of mnm_tbase overflowed around the ends of its
# 700 um wide macro. TopMetal1 is vertical and gives that crossing.
export MAX_ROUTING_LAYER = TopMetal1
export PLACE_DENSITY     = 0.55
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT   = 100

# The SRAM pins lie along one edge. With a 20 um halo two macros placed pin
# edge to pin edge left a 40 um channel that global routing could not clear
# (mnm_snap), so the halo is doubled.
export MACRO_PLACE_HALO = 40 40

# In mnm_tbase the macro placer put the 700 um capture RAM along the bottom
# edge, and the pin placer then put 730 of the 1,725 ports on the die edge
# behind it, from where they could leave only around the macro ends or on
# TopMetal1. The macro is therefore placed by hand, and the die edges that
# it lies against are kept free of pins.
ifeq ($(TOP),mnm_tbase)
  export MACRO_PLACEMENT_TCL = $(MNM_ROOT)/syn/tbase_floorplan.tcl
endif

# The macro placer put both ring RAMs of mnm_host along the bottom edge, and
# the pin placer then put 1,397 ports on the die edge behind them and 252
# beside the corner one. Global routing of that pin placement overflowed
# 6,145 times, all of it in the strip of the RAMs and their halos, and not
# at all with those edge lengths kept free of pins. The RAMs are therefore
# placed by hand as in mnm_tbase.
ifeq ($(TOP),mnm_host)
  export MACRO_PLACEMENT_TCL = $(MNM_ROOT)/syn/host_floorplan.tcl
endif

# In mnm_loop the macro placer put the dump store RAM in the upper left
# corner and the state RAM in the lower left, and the pin placer then put
# 533 ports on the top edge behind the store RAM. Their routes crowded
# past its right end, and the antenna repair of global routing added
# jumpers and diodes there until the reroute failed. Pins are therefore
# kept off the die edges behind and beside both macros. The flow clears
# MACRO_PLACE_HALO before pin placement, so the halo is passed again.
ifeq ($(TOP),mnm_loop)
  export PRE_IO_PLACEMENT_TCL = $(MNM_ROOT)/syn/macro_pin_keepout.tcl
  export MNM_MACRO_HALO       = $(lastword $(MACRO_PLACE_HALO))
endif

# With the pins moved, global routing of mnm_loop ends with no overflow,
# but the antenna repair of that stage still put in 579 jumpers and 255
# diodes, and the reroute after it ran for ten minutes in the maze router
# without an end. The antennas of this unit are therefore repaired after
# detailed routing alone, where the flow repairs and checks them for every
# unit.
ifeq ($(TOP),mnm_loop)
  export SKIP_ANTENNA_REPAIR = 1
endif

# In mnm_trkeng and mnm_loop global routing with the platform's 5 % layer
# adjustment put almost every wire on Metal2 and Metal3 (Metal4 0.4 %
# used), and detailed routing then began with 43,575 and 51,673
# violations, nearly all Metal2 shorts and spacing faults, and converged
# too slowly to finish. Half of Metal2 and Metal3 is kept back for them.
ifneq ($(filter $(TOP),mnm_trkeng mnm_loop),)
  export MNM_LOWER_LAYER_ADJUSTMENT = 0.5
endif

# The SRAM outputs allow only 0.064 pF, and repair does not buffer a net
# driven by a macro, so each loaded output gets one buffer after the
# floorplan (for make sta) and again after global placement, because the
# buffer removal at the start of timing-driven placement takes out the
# first ones. Repair aims 20 % below every capacitance limit.
export POST_FLOORPLAN_TCL    = $(MNM_ROOT)/syn/sram_buffers.tcl
export POST_GLOBAL_PLACE_TCL = $(MNM_ROOT)/syn/sram_buffers.tcl
export CAP_MARGIN            = 20

# Repair after global routing aims higher at the SRAM inputs, whose clock
# tree loses less delay in detailed routing than the register tree, and the
# flow repairs nothing after detailed routing (sram_hold_add.tcl)
export PRE_GLOBAL_ROUTE_TCL  = $(MNM_ROOT)/syn/global_route_setup.tcl
export POST_GLOBAL_ROUTE_TCL = $(MNM_ROOT)/syn/sram_hold_remove.tcl

# Recovery and removal are left out of the floorplan repair, because the
# reset nets are unbuffered until repair_design at placement and no gate
# sizing can mend them. Each later stage is a new process and times them.
export PRE_FLOORPLAN_TCL = $(MNM_ROOT)/syn/floorplan_timing.tcl

# Worst slack per corner, unrouted nets and cell figures for make pnr
export POST_FINAL_REPORT_TCL = $(MNM_ROOT)/syn/final_checks.tcl
