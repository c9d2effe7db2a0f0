# One config for every layout target: DESIGN_NAME selects the unit (tmc_top for synth only)
export PLATFORM            = asap7
export DESIGN_NAME        ?= tmc_top
export DESIGN_NICKNAME     = $(DESIGN_NAME)
export SYN_DIR            := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export TMC_ROOT           := $(abspath $(SYN_DIR)/..)

export VERILOG_FILES       = $(addprefix $(TMC_ROOT)/,$(shell grep -v '^\s*\#' $(TMC_ROOT)/rtl/tmc.f))
export VERILOG_DEFINES     = -D SYNTHESIS -D TMC_SYNTH_MACROS
export SDC_FILE            = $(SYN_DIR)/constraint.sdc
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SYNTH_HIERARCHICAL  = 1
# Keep only unit-sized modules. With the default, each of the timing engine's 600 small timers
# got its own ABC run, which took two hours of the whole-design synthesis.
export SYNTH_MINIMUM_KEEP_SIZE ?= 10000
export ADDER_MAP_FILE      :=

# register-file macros of the reorder buffer (line banks, forward buffers, burst records)
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                             $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                             $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export GDS_ALLOW_EMPTY     = fake.*
export MACRO_PLACE_HALO    = 2 2

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION   ?= 40
# Pin-bound units. The host arbiter moves four 512-bit lines and their masks, and its 5,004 pins
# need a perimeter of 480 um on M4 and M5 alone at the pin placer's two-track spacing. With M6
# and M7 as well, an 86 um square holds about 5,800 pins past the corners and the M5 and M6
# stripes. At 6% utilization the die was so sparse that global placement did not converge.
ifeq ($(DESIGN_NAME),tmc_host_arb)
export CORE_UTILIZATION    =
export DIE_AREA            = 0 0 86 86
export CORE_AREA           = 2 2 84 84
endif
# The reorder buffer's beat side, with 2,404 pins, just misses at 40%.
ifeq ($(DESIGN_NAME),tmc_rob_beat)
export CORE_UTILIZATION    = 30
endif
# The register block, with 4,525 pins, needs about 435 um on M4 and M5 alone. At 30%, detailed
# routing had 12,279 violations after its first pass with pins on M4 and M5, and 11,810 with pins
# on M4 to M7. Nearly all of them were on M2 and M3, below the pin layers, and the second pass
# still left about 9,230, mostly end-of-line keep-outs on M2 and M3. We place it at 25% with a
# density of 0.45 and pad every cell by two sites on each side in global placement and one in
# detailed placement, so that the pins of neighbouring cells get room on M2 and M3.
ifeq ($(DESIGN_NAME),tmc_regs)
export CORE_UTILIZATION    = 25
export PLACE_DENSITY       = 0.45
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
endif
# The init sequencer, with 4,184 pins, needs 402 um on M4 and M5 alone. With M6 and M7 as well,
# 14% gives a square of about 75 um, whose 300 um hold about 5,000 pins at the host arbiter's
# density.
ifeq ($(DESIGN_NAME),tmc_init_seq)
export CORE_UTILIZATION    = 14
endif
# The AXI port, with 6,474 pins (4,480 of them the lookup state of both subchannels), needs about
# 620 um on M4 and M5 alone. With M6 and M7 as well, 35% gives a square of 122 um with 8,776
# pin slots, of which a quarter stay free.
ifeq ($(DESIGN_NAME),tmc_axi_port)
export CORE_UTILIZATION    = 35
endif
# The RAS unit, with 2,943 pins, needs about 283 um.
ifeq ($(DESIGN_NAME),tmc_ras)
export CORE_UTILIZATION    = 20
endif
# The issue stage and the timing engine's control are sized by their pins, at the host arbiter's
# density of 6,144 pin slots on an 86 um square with pins on M4 to M7. The issue stage's 6,641
# pins get a 120 um square with 8,624 slots, which its 4,271 um2 of cells fill to 32%.
ifeq ($(DESIGN_NAME),tmc_sched_issue)
# Yosys's SAT-based resource sharing ran for over 50 minutes on the per-bank tRAS points of the
# column pick without finishing, and the issue stage has no shared arithmetic to gain from it.
# The hierarchical script's first pass takes no arguments, so the part is flattened at once.
export SYNTH_ARGS          = -noabc -noshare
export SYNTH_HIERARCHICAL  = 0
export CORE_UTILIZATION    =
export DIE_AREA            = 0 0 120 120
export CORE_AREA           = 2 2 118 118
endif
# The control's 8,065 pins get a 140 um square with 10,084 slots, and its 4,369 um2 of cells
# fill 24% of the core.
ifeq ($(DESIGN_NAME),tmc_timing_control)
export CORE_UTILIZATION    =
export DIE_AREA            = 0 0 140 140
export CORE_AREA           = 2 2 138 138
endif
# The glue of the wiring levels (syn/glue.py). The subchannel's glue has 4,069 pins for 4,818
# cells, so its die is sized by its pins, at the host arbiter's density with pins on M4 to M7,
# and the scheduler's 2,953 pins likewise. The glue of the reorder buffer and of tmc_top are
# small enough that their cells alone would give a core too small for the power grid.
# Glue ports get no buffers. In the chip a glue cell drives, or is driven by, the port buffer of
# the layout target on the far side, and a second pair of buffers took 40 to 45 ps at WC out of
# budgets of 24 to 41 ps on the single gates between two targets.
ifeq ($(FLOW_VARIANT),glue)
export DONT_BUFFER_PORTS   = 1
ifeq ($(DESIGN_NAME),tmc_subch)
export CORE_UTILIZATION    =
export DIE_AREA            = 0 0 78 78
export CORE_AREA           = 2 2 76 76
endif
ifeq ($(DESIGN_NAME),tmc_sched)
export CORE_UTILIZATION    =
export DIE_AREA            = 0 0 58 58
export CORE_AREA           = 2 2 56 56
endif
ifeq ($(DESIGN_NAME),tmc_rob)
export CORE_UTILIZATION    = 20
endif
ifeq ($(DESIGN_NAME),tmc_top)
export CORE_UTILIZATION    =
export DIE_AREA            = 0 0 20 20
export CORE_AREA           = 2 2 18 18
endif
endif
# Pin layers M4 to M7, for the units above that count on M6 and M7 and for three more. The
# refresh engine's 1,323 pins need 127 um on M4 and M5 alone, against 101 um at 40%, and M6 and
# M7 leave room for about 2,000. The read queue's pick stage (3,686 pins) needs 354 um against
# about 303 um, and gets 5,552 slots on the same square. The read queue (5,338 pins) needs
# 512 um against about 520 um, which leaves the pin placer almost no room.
PINS_M4_M7 := tmc_host_arb tmc_regs tmc_init_seq tmc_refresh tmc_axi_port tmc_sched_rq_pick \
              tmc_sched_rq tmc_sched_issue tmc_timing_control
ifneq ($(filter $(DESIGN_NAME),$(PINS_M4_M7))$(filter glue,$(FLOW_VARIANT)),)
export IO_PLACER_H         = M4 M6
export IO_PLACER_V         = M5 M7
endif
export PLACE_DENSITY      ?= 0.55
# Hold is repaired before detailed routing on estimated wires, and a tmc_prac layout then missed
# hold at BC by 1.2 ps on a registered output, so the repair leaves 15 ps to spare.
export HOLD_SLACK_MARGIN   = 15
export SKIP_LAST_GASP      = 1
