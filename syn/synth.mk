# Bottom-up synthesis and linked timing, run from the repository root by make synth
SHELL       := /bin/bash
.SHELLFLAGS := -o pipefail -c
TOP    ?= tmc_top
OUT    ?= build/synth
PYTHON ?= /usr/bin/python3
ORFS   := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk
DEFINES = -D SYNTHESIS -D TMC_SYNTH_MACROS

# Each unit is synthesized on its own, and a level only wires its units, which it keeps as black
# boxes. Units are listed longest run first, so make -j starts those first.
LEVEL_tmc_subch := tmc_timing tmc_sched tmc_wbuf tmc_phy_if tmc_prac tmc_ecc_dec tmc_ecc_enc \
                   tmc_refresh
LEVEL_tmc_top   := tmc_subch tmc_rob tmc_regs tmc_init_seq tmc_host_arb tmc_ras
# Units over 60,000 cells are laid out by parts, so their parts are synthesized as units too
LEVEL_tmc_rob    := tmc_rob_bank tmc_rob_beat tmc_rob_fetch
LEVEL_tmc_phy_if := tmc_phy_if_rdata tmc_phy_if_wdata
LEVEL_tmc_sched  := tmc_sched_rq tmc_sched_wq tmc_sched_issue tmc_sched_rq_pick
LEVEL_tmc_timing := tmc_timing_control tmc_timing_bank_pre tmc_timing_bank_act \
                    tmc_timing_bank_column

runs_below = $(foreach unit,$(LEVEL_$(1)),$(call runs_below,$(unit))) $(1)
RUNS    := $(call runs_below,$(TOP))
netlist  = $(OUT)/results/asap7/$(1)/$(1)/1_2_yosys.v
NETLISTS := $(foreach run,$(RUNS),$(call netlist,$(run)))
LEVELS   := $(foreach run,$(RUNS),$(if $(LEVEL_$(run)),$(run)))
REPORTS  := $(OUT)/reports/asap7/$(TOP)/$(TOP)

# command slots of the issue stage
TRACE    := tmc_sched_issue/o_issue
# Every layout target below TOP gets an SDC section of port budgets (syn/ports), from the linked
# timing of its instances in TOP. Those of syn/ports come from make synth TOP=tmc_top, so every
# boundary is split as in the chip. The host ports have no run of their own.
WHOLE    := tmc_axi_port tmc_regs tmc_prac tmc_ecc_dec tmc_ecc_enc tmc_host_arb tmc_ras \
            tmc_init_seq tmc_refresh tmc_wbuf
PARTED   := tmc_rob tmc_phy_if tmc_sched tmc_timing
TARGETS  := $(WHOLE) $(foreach unit,$(PARTED),$(LEVEL_$(unit)))
SECTIONS := $(filter-out $(TOP),$(filter $(TARGETS),$(RUNS) $(if $(filter tmc_top,$(TOP)),tmc_axi_port)))
# The glue of a wiring level, its own cells with its units cut out (syn/glue.py), is laid out as
# a target of its own and gets a section too. tmc_timing has no cells of its own.
GLUE     := tmc_top tmc_subch tmc_sched tmc_phy_if tmc_rob
GLUED    := $(filter $(GLUE),$(LEVELS))

.DELETE_ON_ERROR:
.PHONY: all layout layout-report
all: $(REPORTS)/timing_summary.txt
	@status=0; $(PYTHON) syn/report.py synth $(OUT) $(TOP) $(RUNS) --levels $(LEVELS) \
	  --glue $(GLUED) $(if $(SECTIONS),--sections $(SECTIONS) $(GLUED:=_glue)) || status=1; \
	$(if $(filter tmc_top,$(TOP)),stale=; for part in $(SECTIONS) $(GLUED:=_glue); do \
	  cmp -s $(REPORTS)/ports/$$part.sdc syn/ports/$$part.sdc || stale="$$stale $$part"; done; \
	  if [ -n "$$stale" ]; then \
	    echo "syn/ports differs from this run for:$$stale (copy them from $(REPORTS)/ports)"; \
	    status=1; fi;) \
	exit $$status

# Source lists come from slang, so a unit depends only on the files below it. A level depends on
# every file, because a port change of any unit changes its netlist. The macros have no source,
# and slang's notes about them are dropped.
$(OUT)/deps/%.d: syn/config.mk rtl/tmc.f
	mkdir -p $(dir $@)
	slang -q -f rtl/tmc.f --top $* $(DEFINES) --ignore-unknown-modules --Mmodule $@ \
	  --depfile-trim --depfile-target '$(call netlist,$*) $@' 2>&1 | \
	  { grep -v -e "'fake[a-z0-9_]*' not found" -e "referenced in file" || true; }

# Run clean_synth first, because the stock flow does not see a change of the config. A level
# keeps all of its modules, because the size threshold of the hierarchy cannot cost a black box.
define synth_rule
$(call netlist,$(1)): syn/config.mk syn/constraint.sdc
	$(ORFS) -C $(OUT) DESIGN_NAME=$(1) FLOW_VARIANT=$(1) clean_synth > /dev/null
	$(ORFS) -C $(OUT) DESIGN_NAME=$(1) FLOW_VARIANT=$(1) SYNTH_BLACKBOXES='$(LEVEL_$(1))' \
	  $(if $(LEVEL_$(1)),SYNTH_MINIMUM_KEEP_SIZE=) results/asap7/$(1)/$(1)/1_2_yosys.v \
	  > $(OUT)/$(1).log 2>&1 || { tail -20 $(OUT)/$(1).log; exit 1; }
endef
$(foreach run,$(RUNS),$(eval $(call synth_rule,$(run))))
$(if $(filter tmc_axi_port,$(RUNS)),,$(eval $(call synth_rule,tmc_axi_port)))

# Ports on paths through each layout target, from its own netlist. The host ports are modules
# of the tmc_top netlist, one per PORT parameter, which only numbers the port, so the first
# stands for all four.
THROUGH := $(OUT)/through
$(THROUGH)/%.txt: syn/through.tcl
	mkdir -p $(THROUGH)
	NETLIST=$(call netlist,$(if $(filter tmc_axi_port,$*),tmc_top,$*)) OUT=$@ \
	  DESIGNS='$(if $(filter tmc_axi_port,$*),tmc_axi_port$$tmc_top.g_port\[0\].u_port,$*)' \
	  PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 sta -no_init -no_splash -exit syn/through.tcl \
	  > $(THROUGH)/$*.log 2>&1 || { tail -5 $(THROUGH)/$*.log; exit 1; }
$(foreach target,$(SECTIONS),$(eval $(THROUGH)/$(target).txt: $(call netlist,$(if $(filter tmc_axi_port,$(target)),tmc_top,$(target)))))

# The glue's map names the linked pin behind each of its port bits.
define glue_rule
$(OUT)/glue/$(1).v $(OUT)/glue/$(1).map &: $(call netlist,$(1)) \
  $(foreach unit,$(LEVEL_$(1)),$(call netlist,$(unit))) syn/glue.py
	mkdir -p $(OUT)/glue
	FLOW_HOME=$(FLOW_HOME) $(PYTHON) syn/glue.py $(1) $(call netlist,$(1)) $(OUT)/glue/$(1).v \
	  $(OUT)/glue/$(1).map $(foreach unit,$(LEVEL_$(1)),$(call netlist,$(unit))) \
	  $(if $(filter tmc_top,$(1)),--cut 'tmc_axi_port$$$$*')
endef
$(foreach level,$(GLUE),$(eval $(call glue_rule,$(level))))

$(REPORTS)/timing_summary.txt: $(NETLISTS) $(foreach target,$(SECTIONS),$(THROUGH)/$(target).txt) \
  $(foreach level,$(GLUED),$(OUT)/glue/$(level).map) \
  syn/timing.tcl syn/constraint.sdc syn/port_delays.sdc $(wildcard syn/ports/$(TOP).sdc)
	mkdir -p $(REPORTS)
	DESIGN_NAME=$(TOP) NETLISTS='$(NETLISTS)' LEVELS='$(LEVELS)' TRACE='$(TRACE)' \
	  SECTIONS='$(SECTIONS)' THROUGH_DIR=$(THROUGH) GLUE='$(GLUED)' GLUE_DIR=$(OUT)/glue \
	  REPORTS_DIR=$(REPORTS) PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 \
	  sta -no_init -no_splash -exit syn/timing.tcl > $(REPORTS)/timing.log

-include $(foreach run,$(sort $(RUNS) tmc_axi_port),$(OUT)/deps/$(run).d)

# Layouts (make pnr) run in the same flow folder, so each takes the netlist that make synth left
# if it is still current, and the largest start first. A wiring level's entry lays out its
# glue. The flow writes its canonical SDC once after synthesis, so a newer section, delay script
# or SDC restarts the layout there.
LAYOUT  := $(OUT)/layout
UNITS   ?= tmc_sched_rq tmc_sched_issue tmc_sched_wq tmc_phy_if_wdata tmc_axi_port \
           tmc_phy_if_rdata tmc_sched_rq_pick tmc_timing_control tmc_regs tmc_prac tmc_wbuf \
           tmc_timing_bank_pre tmc_timing_bank_act tmc_rob_fetch tmc_timing_bank_column \
           tmc_ecc_dec tmc_host_arb tmc_rob_bank tmc_phy_if tmc_rob_beat tmc_ras tmc_init_seq \
           tmc_sched tmc_subch tmc_ecc_enc tmc_refresh tmc_rob tmc_top
ifeq ($(origin UNITS),file)
ifneq ($(sort $(UNITS)),$(sort $(TARGETS) $(GLUE)))
$(error the layout list differs from the layout targets $(sort $(TARGETS) $(GLUE)))
endif
endif
layout: $(foreach unit,$(UNITS),$(LAYOUT)/$(unit).txt)

layout-report:
	@$(PYTHON) syn/report.py layouts $(OUT) \
	  $(foreach unit,$(UNITS),$(unit):$(if $(filter $(GLUE),$(unit)),glue,$(unit)))

# 1 design, 2 flow variant, 3 netlist, 4 flow settings, 5 section
define layout_rule
$(LAYOUT)/$(1).txt: $(3) syn/ports/$(5).sdc syn/port_delays.sdc syn/constraint.sdc \
  syn/signoff.tcl syn/report.py
	mkdir -p $(LAYOUT)
	sdc=$(OUT)/results/asap7/$(1)/$(2)/1_synth.sdc; \
	for input in syn/ports/$(5).sdc syn/port_delays.sdc syn/constraint.sdc; do \
	  [ -e $$$$sdc ] && [ ! $$$$input -nt $$$$sdc ] || rm -f $$$$sdc $(OUT)/results/asap7/$(1)/$(2)/1_synth.odb; \
	done
	$(ORFS) -C $(OUT) DESIGN_NAME=$(1) FLOW_VARIANT=$(2) $(4) > $(LAYOUT)/$(1).log 2>&1 || \
	  { tail -20 $(LAYOUT)/$(1).log; exit 1; }
	cd $(OUT) && PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 RESULTS_DIR=results/asap7/$(1)/$(2) \
	  REPORTS_DIR=reports/asap7/$(1)/$(2) openroad -no_init -exit $(CURDIR)/syn/signoff.tcl \
	  > logs/asap7/$(1)/$(2)/signoff.log 2>&1 || { tail -20 logs/asap7/$(1)/$(2)/signoff.log; exit 1; }
	$(PYTHON) syn/report.py layout $(OUT) $(1) $(2) > $$@.tmp || { cat $$@.tmp; rm -f $$@.tmp; exit 1; }
	mv $$@.tmp $$@
	cat $$@
endef
$(foreach unit,$(TARGETS),$(eval $(call layout_rule,$(unit),$(unit),$(call netlist,$(unit)),,$(unit))))
$(foreach level,$(GLUE),$(eval $(call layout_rule,$(level),glue,$(OUT)/glue/$(level).v,\
  SYNTH_NETLIST_FILES=$(abspath $(OUT)/glue/$(level).v),$(level)_glue)))
