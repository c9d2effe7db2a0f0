# Thielsen-DMC build targets
SHELL        := /bin/bash
ROOT         := $(abspath .)
BUILD        ?= $(ROOT)/build
PYTHON       ?= /usr/bin/python3
TOP          ?= tmc_top
RTL_F        := rtl/tmc.f
RTL_SRCS     := $(shell grep -v '^\s*\#' $(RTL_F))
JOBS         ?= $(shell nproc)
# proof harnesses, each with the RTL it reads (as in its .sby file)
FORMAL_SRCS  := $(wildcard dv/formal/*.sv)
ABO_SRCS     := $(foreach f,$(shell grep -v '^\s*\#' dv/formal/files.f),$(firstword $(wildcard rtl/$(f) dv/formal/$(f))))
DEBT_SRCS    := rtl/tmc_pkg.sv rtl/tmc_maint_arb.sv rtl/tmc_refresh.sv rtl/tmc_init_seq_power.sv \
                dv/formal/refresh_debt_env.sv
DEBT_BMC     := -GREFI_MAX=400 -GPOSTPONE_FIELD_MAX=2 -GPULLIN_FIELD_MAX=1
export TMPDIR ?= /tmp

.PHONY: all lint lint-verible lint-format lint-verilator lint-slang elab test regs model formal \
        formal-bmc synth pnr gls mutants mutants-draw coverage coverage-check regress clean

all: lint elab test

lint: lint-verible lint-format lint-verilator lint-slang

lint-verible:
	verible-verilog-lint --rules_config=rtl/lint/verible.rules $(RTL_SRCS) $(FORMAL_SRCS)

lint-format:
	@status=0; for f in $(RTL_SRCS) $(FORMAL_SRCS); do \
	  verible-verilog-format --flagfile=.verible-format --verify $$f > /dev/null 2>&1 || \
	    { echo "format: $$f differs from verible-verilog-format"; status=1; }; \
	done; exit $$status

# The DFG peephole pass takes minutes on the scheduler and adds nothing to lint. The harnesses
# are linted with their cover code, which holds everything the other runs read.
lint-verilator:
	verilator --lint-only -Wall -fno-dfg-peephole rtl/lint/verilator.vlt -f $(RTL_F) --top-module $(TOP)
	verilator --lint-only -Wall -DFORMAL -DCOVER -DLEMMAS dv/formal/lint.vlt $(ABO_SRCS) --top-module prac_abo_wrap
	verilator --lint-only -Wall -DCOVER dv/formal/lint.vlt $(DEBT_SRCS) --top-module refresh_debt_env
	verilator --lint-only -Wall -DCOVER $(DEBT_BMC) dv/formal/lint.vlt $(DEBT_SRCS) --top-module refresh_debt_env

lint-slang:
	slang -q -f $(RTL_F) --top $(TOP)
	slang -q -D FORMAL -D COVER -D LEMMAS $(ABO_SRCS) --top prac_abo_wrap
	slang -q -D COVER $(DEBT_SRCS) --top refresh_debt_env
	slang -q -D COVER $(DEBT_BMC) $(DEBT_SRCS) --top refresh_debt_env

# Yosys elaborates the whole design and must find no latch, loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -s syn/elab.ys
	@echo "elab: clean"

test:
	JOBS=$(JOBS) dv/run_tests.sh $(BUILD)/test $(FILTER)

# Every bench built with coverage, the suite run, and the verdict of coverage-check on its data.
# The exit status is the whole verdict: a failed test, missing data, a unit below 90% line or
# branch, an empty required bin, a stale waiver or an unparsed report all fail it.
COVERAGE_DATA ?= $(BUILD)/coverage
# kinds of code point in the data (CI's test builds carry line and branch points only)
COVERAGE_KINDS ?= line branch expr toggle

coverage:
	@tests=0; check=0; COVERAGE=1 JOBS=$(JOBS) dv/run_tests.sh $(BUILD)/coverage $(FILTER) || tests=1; \
	  $(MAKE) --no-print-directory coverage-check COVERAGE_DATA=$(BUILD)/coverage || check=1; \
	  [ $$tests -eq 0 ] || echo "coverage: FAIL, a test failed or did not build in the coverage build"; \
	  [ $$tests -eq 0 ] && [ $$check -eq 0 ]

# Report and verdict on the data of an earlier coverage run, without running the suite again
coverage-check:
	@test -d '$(COVERAGE_DATA)/dat' || { echo "coverage: FAIL, no data folder $(COVERAGE_DATA)/dat"; exit 1; }
	@set -o pipefail; $(PYTHON) dv/coverage/report.py '$(COVERAGE_DATA)' --kinds '$(COVERAGE_KINDS)' | tee '$(COVERAGE_DATA)/report.txt'

# Outside CI: every random top-level test at SEEDS drawn seeds (or at the seeds listed in SEED_LIST),
# or only those whose names match the regular expression FILTER
SEEDS ?= 20
regress:
	JOBS=$(JOBS) FILTER='$(FILTER)' dv/regress.sh $(BUILD)/regress $(SEEDS) $(SEED_LIST)

regs:
	$(PYTHON) rtl/regs/gen_regs.py

model:
	$(MAKE) -C dv/model BUILD=$(BUILD)/model

# Unbounded proofs (PDR for the ABO window, k-induction for the refresh debt) and the cover runs,
# about an hour on two cores
formal:
	@ls dv/formal/*.sby > /dev/null 2>&1 || { echo "formal: no proof is written yet"; exit 1; }
	JOBS=$(JOBS) dv/formal/run.sh $(BUILD)/formal

# The same properties checked to a fixed depth, and the cover runs, for CI
formal-bmc:
	JOBS=$(JOBS) dv/formal/run.sh --bounded $(BUILD)/formal-bmc

# Synthesis and slow-corner timing of TOP, unit by unit below it (syn/synth.mk)
synth:
	mkdir -p $(BUILD)/synth
	$(MAKE) -f syn/synth.mk -j $(JOBS) TOP=$(TOP) OUT=$(BUILD)/synth PYTHON=$(PYTHON)

# Layout of every layout target by the stock flow, or of UNIT alone, each checked for unrouted
# nets, DRC, setup and hold at the slow and the fast corner and its port delays. Detailed
# routing of the read queue took 21 GB, so one layout runs at a time unless PNR_JOBS says more.
PNR_JOBS ?= 1

pnr:
	mkdir -p $(BUILD)/synth
	@status=0; $(MAKE) -k -f syn/synth.mk -j $(PNR_JOBS) OUT=$(BUILD)/synth PYTHON=$(PYTHON) \
	  $(if $(UNIT),UNITS='$(UNIT)') layout || status=1; \
	$(MAKE) --no-print-directory -f syn/synth.mk OUT=$(BUILD)/synth PYTHON=$(PYTHON) \
	  $(if $(UNIT),UNITS='$(UNIT)') layout-report || status=1; exit $$status

# Netlist checks of one synthesized unit with every run below it, after make synth TOP=<unit> or
# TOP=tmc_top with the same BUILD. UNIT=all checks every unit and part below tmc_top. TEST names
# tests of the unit's bench to run on the netlist (all for every one), default dv/gls/tests.txt.
gls:
	JOBS=$(JOBS) dv/gls/gls.sh $(or $(UNIT),$(TOP)) $(BUILD) $(TEST)

# Each row against the test that kills it. MUTANT=M01,M02 picks rows, WHOLE=1 runs each row
# against its whole bench and names the first test that kills it, and RECORD=1 (with WHOLE=1)
# writes that test into the table.
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants --jobs $(JOBS) \
	  $(if $(MUTANT),--only $(MUTANT)) $(if $(WHOLE),--whole) $(if $(RECORD),--record)

mutants-draw:
	$(PYTHON) dv/mutants/draw_mutants.py

clean:
	rm -rf $(BUILD)
