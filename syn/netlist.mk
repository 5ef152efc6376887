# ==============================================================================
# netlist.mk : simulation of a synthesized netlist
# ==============================================================================

.PHONY: xstart netlist-test netlist-models

NETLIST          ?=
RESET_CYCLES     ?= 1
CHECK_CYCLES     ?= 16
NETLIST_BENCH    ?= top
NETLIST_TESTCASE ?= test_short_reduction

# Icarus, because the Verilator front end took about 23 kB and 1.7 ms per
# cell on the unit netlists, which for the 1.5 to 2.2 million cells of
# inr_top is more memory than the machine has, before a C++ compile of about
# 1 kB per cell. Icarus needed about 10 kB per cell to compile and 4 kB to
# run, and simulated about 3.6 million cell-cycles a second (1,452,172 cells
# for 1,883 cycles in 755 s).
NETLIST_SIM      ?= icarus

STDCELL_DIR   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_FAMILIES = AO INVBUF OA SEQ SIMPLE
CELL_MODELS   = $(foreach family,$(CELL_FAMILIES),$(wildcard $(STDCELL_DIR)/asap7sc7p5t_$(family)_RVT_*.v)) \
                $(STDCELL_DIR)/empty.v
MACRO_MODELS  = $(addprefix rtl/,$(shell grep -v -e '^\s*//' -e '^\s*$$' rtl/inr_macros.f))

XSTART_BUILD  = $(BUILD)/xstart/$(UNIT)
XSTART_BENCH  = dv/netlist/$(UNIT)_xstart.sv

# ------------------------------------------------------------------------------
# Netlist and models
# ------------------------------------------------------------------------------

# Every flop and memory must start at X, so a model that sets its state in an
# initial block would hide the very faults that the reset check looks for
netlist-models:
	@test -n "$(NETLIST)" || { echo "netlist: NETLIST is not set"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "netlist: FLOW_HOME is not set"; exit 1; }
	@for family in $(CELL_FAMILIES); do \
	  case "$(CELL_MODELS)" in \
	    *asap7sc7p5t_$${family}_RVT_*) ;; \
	    *) echo "netlist: no $$family cell model in $(STDCELL_DIR)"; exit 1 ;; \
	  esac; \
	done
	@for file in $(NETLIST) $(CELL_MODELS) $(MACRO_MODELS); do \
	  test -f $$file || { echo "netlist: missing $$file"; exit 1; }; \
	done
	@if grep -l -E '^\s*initial\b' $(CELL_MODELS) $(MACRO_MODELS); then \
	  echo "netlist: the models above set their state at time 0"; exit 1; \
	fi

# ------------------------------------------------------------------------------
# Reset from X in Icarus
# ------------------------------------------------------------------------------

# Icarus reports the specify blocks of some sequential cells as unsupported
# and ignores them, which is harmless in a simulation without delays
xstart: netlist-models
	@test -f $(XSTART_BENCH) || { echo "xstart: no bench $(XSTART_BENCH) for $(UNIT)"; exit 1; }
	@mkdir -p $(XSTART_BUILD)
	@iverilog -g2012 -s $(UNIT)_xstart -I dv/netlist -o $(XSTART_BUILD)/xstart.vvp \
	  $(XSTART_BENCH) $(NETLIST) $(CELL_MODELS) $(MACRO_MODELS) \
	  > $(XSTART_BUILD)/iverilog.log 2>&1 || { cat $(XSTART_BUILD)/iverilog.log; exit 1; }
	@vvp -n $(XSTART_BUILD)/xstart.vvp +RESET_CYCLES=$(RESET_CYCLES) +CHECK_CYCLES=$(CHECK_CYCLES) \
	  > $(XSTART_BUILD)/xstart.log 2>&1; \
	status=$$?; \
	cat $(XSTART_BUILD)/xstart.log; \
	test $$status -eq 0 && grep -q "^xstart: PASS" $(XSTART_BUILD)/xstart.log

# ------------------------------------------------------------------------------
# One top-level test on the netlist
# ------------------------------------------------------------------------------

netlist-test: netlist-models
	$(PYTHON) dv/netlist/run.py \
	  --netlist $(NETLIST) \
	  --models $(CELL_MODELS) $(MACRO_MODELS) \
	  --bench $(NETLIST_BENCH) \
	  --testcase $(or $(TESTCASE),$(NETLIST_TESTCASE)) \
	  --simulator $(NETLIST_SIM) \
	  --seed $(or $(SEED),1) \
	  --jobs $(JOBS) \
	  --build $(BUILD)/netlist-test
