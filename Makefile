# ==============================================================================
# Makefile : lint, elaboration, tests and models
# ==============================================================================

PYTHON   ?= python3
BUILD    ?= build
TESTCASE ?=
SEED     ?=
BENCH    ?=

# Shipped builds: the full design and each unit with its submodules
UNITS    := inr_alu inr_bank inr_ingress inr_xbar inr_egress inr_ctx inr_slot \
            inr_track inr_retx inr_fault inr_csr
BUILDS   := inr_top $(UNITS)

export TMPDIR := /tmp

.PHONY: all lint lint-verilator lint-slang elab test mutants mutants-draw model clean

all: lint elab test

# ------------------------------------------------------------------------------
# Lint
# ------------------------------------------------------------------------------

lint: lint-verilator lint-slang

lint-verilator:
	@set -e; for build in $(BUILDS); do \
	  echo "verilator lint $$build"; \
	  (cd rtl && verilator --lint-only -Wall --top-module $$build inr_lint.vlt -f $$build.f); \
	done

lint-slang:
	@set -e; for build in $(BUILDS); do \
	  echo "slang $$build"; \
	  (cd rtl && slang --quiet --top $$build -f $$build.f); \
	done

# ------------------------------------------------------------------------------
# Elaboration check of the whole design
# ------------------------------------------------------------------------------

elab:
	@mkdir -p $(BUILD)/elab
	cd rtl && yosys -q -l ../$(BUILD)/elab/yosys.log -s ../syn/elab.ys

# ------------------------------------------------------------------------------
# Simulation
# ------------------------------------------------------------------------------

test:
	$(if $(BENCH)$(TESTCASE),,$(PYTHON) -m pytest -q -p no:cacheprovider dv/model)
	$(PYTHON) dv/run.py $(BENCH) \
	  $(if $(TESTCASE),--testcase $(TESTCASE)) \
	  $(if $(SEED),--seed $(SEED)) \
	  --build $(BUILD)/sim

# ------------------------------------------------------------------------------
# Mutants: deliberate one-line faults, each run on a copy of the tree
# ------------------------------------------------------------------------------

MUTANT_UNITS ?= alu bank csr ctx egress fault ingress slot track xbar retx

mutants:
	$(PYTHON) dv/mutants/run.py --jobs 4

mutants-draw:
	$(PYTHON) dv/mutants/draw.py --seed 11 $(MUTANT_UNITS)

# ------------------------------------------------------------------------------
# Synthesis and layout with the OpenROAD flow (outside CI)
# ------------------------------------------------------------------------------

.PHONY: synth pnr

UNIT ?= inr_top

synth:
	BUILD=$(abspath $(BUILD)) syn/pnr.sh $(UNIT) synth

pnr:
	BUILD=$(abspath $(BUILD)) syn/pnr.sh $(UNIT) layout

# ------------------------------------------------------------------------------
# Murphi models (outside CI)
# ------------------------------------------------------------------------------

model:
	$(MAKE) -C model BUILD=$(abspath $(BUILD))/model

clean:
	rm -rf $(BUILD)
