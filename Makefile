# ==============================================================================
# Makefile : lint, elaboration, tests, coverage, proofs and models
# ==============================================================================

PYTHON   ?= python3
BUILD    ?= build
TESTCASE ?=
SEED     ?=
BENCH    ?=
JOBS     ?= $(shell nproc)
COVERAGE ?=

# Shipped builds: the full design and each unit with its submodules
UNITS    := inr_alu inr_bank inr_ingress inr_xbar inr_egress inr_ctx inr_slot \
            inr_track inr_retx inr_fault inr_csr
# Submodules laid out alone, each from a list of its own
PARTS    := inr_ingress_parse inr_ingress_align inr_ingress_release \
            inr_egress_window inr_egress_pack inr_egress_ctx inr_egress_pending \
            inr_egress_done_queue inr_xbar_slice
# Laid out around laid-out parts, taken as hard blocks
ASSEMBLED := inr_egress_port inr_egress
BUILDS   := inr_top $(UNITS) $(PARTS) $(filter-out $(UNITS),$(ASSEMBLED))

export TMPDIR := /tmp

.PHONY: all lint lint-verilator lint-slang elab test coverage coverage-report mutants \
        mutants-draw formal model clean

all: lint elab test

# ------------------------------------------------------------------------------
# Lint
# ------------------------------------------------------------------------------

# The builds are independent, so they run in parallel, the slowest first
LINT_ORDER := inr_egress inr_top $(filter-out inr_egress inr_top,$(BUILDS))
LINT_BUILDS = $(filter $(BUILDS),$(LINT_ORDER))

lint:
	@$(MAKE) --no-print-directory -j$(JOBS) -Otarget \
	  $(addprefix lint-verilator-,$(LINT_BUILDS)) $(addprefix lint-slang-,$(LINT_BUILDS))

lint-verilator:
	@$(MAKE) --no-print-directory -j$(JOBS) -Otarget $(addprefix lint-verilator-,$(LINT_BUILDS))

lint-slang:
	@$(MAKE) --no-print-directory -j$(JOBS) -Otarget $(addprefix lint-slang-,$(LINT_BUILDS))

lint-verilator-%:
	@echo "verilator lint $*"
	@cd rtl && verilator --lint-only -Wall --top-module $* inr_lint.vlt -f $*.f

lint-slang-%:
	@echo "slang $*"
	@cd rtl && slang --quiet --top $* -f $*.f

# ------------------------------------------------------------------------------
# Elaboration check of the whole design
# ------------------------------------------------------------------------------

elab:
	@mkdir -p $(BUILD)/elab
	cd rtl && yosys -q -l $(abspath $(BUILD))/elab/yosys.log -s ../syn/elab.ys

# ------------------------------------------------------------------------------
# Simulation
# ------------------------------------------------------------------------------

# COVERAGE=1 builds with line coverage in a folder of its own and keeps each
# test's coverage data there for make coverage-report, and the mutants then
# reuse that build. It is not exported, because cocotb takes COVERAGE in the
# environment as a request for Python code coverage.
SIM_BUILD := $(BUILD)/$(if $(filter 1,$(COVERAGE)),cov,sim)
unexport COVERAGE

test:
	$(PYTHON) dv/run.py $(BENCH) \
	  --jobs $(JOBS) \
	  $(if $(BENCH)$(TESTCASE),,--model dv/model) \
	  $(if $(TESTCASE),--testcase $(TESTCASE)) \
	  $(if $(SEED),--seed $(SEED)) \
	  $(if $(filter 1,$(COVERAGE)),--coverage) \
	  --build $(SIM_BUILD)

# ------------------------------------------------------------------------------
# Coverage: line and branch figures of the RTL, and the test plan's cover points
# ------------------------------------------------------------------------------

COVER_BUILD   := $(BUILD)/cov
COVER_REPORTS := $(BUILD)/coverage

# Failing tests do not stop the reports, which count what the tests reached
coverage:
	-$(PYTHON) dv/run.py --coverage --jobs $(JOBS) $(if $(SEED),--seed $(SEED)) --build $(COVER_BUILD)
	@$(MAKE) --no-print-directory coverage-report

coverage-report:
	@status=0; \
	$(PYTHON) dv/coverage/report.py --build $(COVER_BUILD) --out $(COVER_REPORTS) || status=1; \
	$(PYTHON) dv/coverage/cover_points.py --build $(COVER_BUILD) --out $(COVER_REPORTS) || status=1; \
	exit $$status

# ------------------------------------------------------------------------------
# Mutants: deliberate one-line faults, each run on a copy of the tree
# ------------------------------------------------------------------------------

MUTANT_UNITS ?= alu bank csr ctx egress fault ingress slot track xbar retx

# A mutant of a coverage build is built with coverage too, or none of the
# reused objects match. The baselines rerun their tests in the reused run
# folders, so the coverage report is taken before the mutants.
mutants:
	$(if $(filter 1,$(COVERAGE)),INR_COVERAGE_BUILD=1) $(PYTHON) dv/mutants/run.py --jobs $(JOBS) \
	  --reuse-build $(SIM_BUILD) --build $(BUILD)/mutants

mutants-draw:
	$(PYTHON) dv/mutants/draw.py --seed 11 $(MUTANT_UNITS)

# ------------------------------------------------------------------------------
# Formal proofs: one sby task per proof, in parallel
# ------------------------------------------------------------------------------

FORMAL_DIR    := dv/formal
FORMAL_BUILD   = $(abspath $(BUILD))/formal
FORMAL_PROOFS ?= inr_fifo.depth2 inr_fifo.depth3 inr_fifo.depth4 \
                 inr_fault_queue.depth2 inr_fault_queue.depth4 \
                 inr_csr.axil \
                 inr_xbar.route inr_xbar.lanes inr_xbar.order inr_xbar.delivery \
                 inr_slot.free4 inr_slot.free8 inr_slot.owner \
                 inr_track.decide inr_track.reach inr_track.pipe inr_track.pipe_reach \
                 inr_retx.disarm_slot inr_retx.disarm_group inr_retx.window_slot \
                 inr_retx.window_group inr_retx.stall_slot inr_retx.stall_group inr_retx.cover \
                 inr_bank.sum \
                 inr_egress_pending.depth2 inr_egress_pending.depth3 inr_egress_pending.depth4 \
                 inr_egress_ctx.sequence \
                 inr_egress_done_queue.depth2 inr_egress_done_queue.depth4 \
                 inr_egress.glue inr_egress.done inr_egress.paths

formal:
	@mkdir -p $(FORMAL_BUILD)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix formal-,$(FORMAL_PROOFS)); \
	status=$$?; \
	echo "formal: $$(( $$(date +%s) - start )) s wall"; \
	exit $$status

# A proof passes only when sby ends with PASS. FAIL, ERROR, UNKNOWN and
# TIMEOUT all fail the target.
formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@work=$(FORMAL_BUILD)/$*; \
	cd $(FORMAL_DIR) && sby -f -d $$work $(basename $*).sby $(patsubst .%,%,$(suffix $*)) \
	  > $$work.log 2>&1; \
	result=$$(grep -h "DONE" $$work/logfile.txt 2>/dev/null | tail -n 1 | sed 's/.*DONE (\([A-Z]*\).*/\1/'); \
	mode=$$(sed -n 's/^mode *//p' $$work/config.sby 2>/dev/null); \
	depth=$$(sed -n 's/^depth *//p' $$work/config.sby 2>/dev/null); \
	time=$$(grep -h "Elapsed clock time" $$work/logfile.txt 2>/dev/null | sed 's/.*(\([0-9]*\))/\1/'); \
	echo "formal $*: $${result:-ERROR} ($$mode$${depth:+ depth $$depth}, $${time:-?} s)"; \
	test "$$result" = PASS -a -f $$work/PASS || { tail -n 20 $$work.log; exit 1; }

# ------------------------------------------------------------------------------
# Synthesis and layout with the OpenROAD flow (outside CI)
# ------------------------------------------------------------------------------

.PHONY: synth netlist pnr layout-table

UNIT     ?= inr_top
TOP_SIZE ?=
export TOP_SIZE

synth:
	BUILD=$(abspath $(BUILD)) syn/pnr.sh $(UNIT) synth

# TOP_SIZE=reduced takes inr_top at the sizes of the netlist simulations
netlist:
	BUILD=$(abspath $(BUILD)) syn/pnr.sh $(UNIT) netlist

# Layout builds of make pnr: every unit, except those laid out by part, and
# every part, then the egress assembled from its laid-out parts. An
# assembled build takes the abstracts of the builds before it as hard
# blocks, and fails if one of them is missing. Reduced sizes and the blocks
# are set in syn/config.mk.
SPLIT_UNITS := inr_xbar inr_ingress inr_egress
PNR_BUILDS  ?= $(filter-out $(SPLIT_UNITS),$(UNITS)) $(PARTS) $(ASSEMBLED)

# Without UNIT on the command line, every build in turn. A build that fails
# does not stop the ones after it, and the target fails at the end.
pnr:
ifeq ($(origin UNIT),file)
	@failed=""; \
	for build in $(PNR_BUILDS); do \
	  BUILD=$(abspath $(BUILD)) syn/pnr.sh $$build layout || failed="$$failed $$build"; \
	done; \
	$(PYTHON) syn/layout_table.py --build $(BUILD) $(PNR_BUILDS) || failed="$$failed (table)"; \
	if [ -n "$$failed" ]; then echo "make pnr: failed:$$failed"; exit 1; fi; \
	echo "make pnr: all $(words $(PNR_BUILDS)) layouts pass"
else
	BUILD=$(abspath $(BUILD)) syn/pnr.sh $(UNIT) layout
endif

# README layout rows of the builds named in UNITS, or of every layout build,
# from their reports
layout-table:
	$(PYTHON) syn/layout_table.py --build $(BUILD) --readme README.md \
	  $(if $(filter command line,$(origin UNITS)),$(UNITS),$(PNR_BUILDS))

include syn/netlist.mk

# ------------------------------------------------------------------------------
# Murphi models (outside CI)
# ------------------------------------------------------------------------------

model:
	$(MAKE) -C model BUILD=$(abspath $(BUILD))/model

clean:
	rm -rf $(BUILD)
