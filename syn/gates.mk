GATES_BUILD  := $(BUILD)/gates
GATES_BLOCKS ?= rvm_err_log rvm_csr rvm_mem_port rvm_l2_atomic rvm_xbar rvm_l2_lock rvm_l2_replay
GATES_JOBS   ?= 2
# The testbench classes take over 4 GB to compile at -O2, and the models are run for a few tests
# only, so they are compiled without optimization.
GATES_CFLAGS ?= -O0

# Netlists come from the layout flow (GATES_FROM=pnr, GATES_STAGE=1_2_yosys or 6_final) or are
# mapped here by Yosys in the same way (GATES_FROM=yosys). A unit of GATES_WRAPPED is laid out
# through its two-SM wrapper <unit>_block in syn/pnr, the others as they are at their default
# parameters, which the two-SM slice shares.
GATES_FROM        ?= yosys
GATES_STAGE       ?= 6_final
GATES_PNR_RESULTS ?= $(BUILD)/pnr/results/asap7
GATES_WRAPPED     := rvm_err_log rvm_csr rvm_mem_port rvm_l2_atomic rvm_xbar
GATES_RUN         := $(GATES_BUILD)/$(if $(filter pnr,$(GATES_FROM)),$(GATES_STAGE),yosys)

gates_design  = $(if $(filter $(1),$(GATES_WRAPPED)),$(1)_block,$(1))
gates_netlist = $(if $(filter pnr,$(GATES_FROM)),$(GATES_PNR_RESULTS)/$(call gates_design,$(1))/base/$(GATES_STAGE).v,$(GATES_BUILD)/yosys/$(call gates_design,$(1)).v)

# a block whose layout netlist is missing fails, and the others are still checked
GATES_PRESENT := $(if $(filter pnr,$(GATES_FROM)),$(foreach block,$(GATES_BLOCKS),$(if $(wildcard $(call gates_netlist,$(block))),$(block))),$(GATES_BLOCKS))
GATES_MISSING := $(filter-out $(GATES_PRESENT),$(GATES_BLOCKS))

GATES_CELLS       := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATES_CELL_MODELS := $(sort $(wildcard $(GATES_CELLS)/asap7sc7p5t_*RVT*.v)) $(GATES_CELLS)/empty.v
GATES_MACRO_MODELS := $(filter rtl/asap7/%,$(shell cat $(RTL_F)))

# the top-level tests that exercise each block
GATES_TESTS_rvm_err_log   := err_storm
GATES_TESTS_rvm_csr       := csr_regs irq_sources
GATES_TESTS_rvm_mem_port  := random port_sector_limit
GATES_TESTS_rvm_l2_atomic := atomics random_atomics
GATES_TESTS_rvm_xbar      := random
GATES_TESTS_rvm_l2_lock   := ecc_single atomic_lock
GATES_TESTS_rvm_l2_replay := write_order
GATES_TESTS := $(sort $(foreach block,$(GATES_PRESENT),$(GATES_TESTS_$(block))))

# Every netlist is copied beside the model, its module renamed to <unit>_block where it carries
# the unit's own name, so that the shell in syn/gates/shell can take the unit's place.
GATES_SIM_NETLISTS := $(foreach block,$(GATES_PRESENT),$(GATES_RUN)/netlist/$(block).v)
GATES_TOP_SRC := $(filter-out $(foreach block,$(GATES_PRESENT),rtl/$(block).sv),$(shell cat $(RTL_F))) \
  $(foreach block,$(GATES_PRESENT),syn/gates/shell/$(block).sv) $(GATES_SIM_NETLISTS) $(GATES_CELL_MODELS)

.PHONY: gates gates-top gates-reset gates-missing pnr-gates

gates: gates-reset gates-top

gates-missing:
	@$(foreach block,$(GATES_MISSING),echo "gates: $(block) FAIL, no netlist at $(call gates_netlist,$(block))";) \
	test -z "$(GATES_MISSING)"

$(GATES_BUILD)/yosys/%.v: syn/gates/synth.tcl $(shell cat $(RTL_F)) \
    $(foreach lib,$(ASAP7_CELLS),$(SYNTH_BUILD)/lib/$(lib).lib)
	@mkdir -p $(@D)
	@echo "gates: mapping $*"
	@GATES_TOP=$* GATES_WRAPPER="$(wildcard syn/pnr/$*.sv)" GATES_NETLIST=$@ \
	GATES_CELL_LIBS="$(foreach lib,$(ASAP7_CELLS),$(SYNTH_BUILD)/lib/$(lib).lib)" \
	GATES_DFF_LIB=$(ASAP7_LIB)/$(ASAP7_DFF).lib GATES_MACROS="$(ASAP7_MACROS)" \
	  yosys -q -l $(@D)/$*.log -c syn/gates/synth.tcl > /dev/null

define gates_copy
$(GATES_RUN)/netlist/$(1).v: $(call gates_netlist,$(1))
	@mkdir -p $$(@D)
	sed -E 's/^module $(1)([ (])/module $(1)_block\1/' $$< > $$@
endef
$(foreach block,$(GATES_PRESENT),$(eval $(call gates_copy,$(block))))

# one model with every present block in gates, then every test of those blocks
gates-top: $(GATES_SIM_NETLISTS)
	@status=0; \
	$(MAKE) --no-print-directory gates-missing || status=1; \
	$(if $(GATES_PRESENT),echo "gates-top: $(GATES_PRESENT) from $(GATES_RUN)/netlist";) \
	$(foreach test,$(GATES_TESTS), \
	  $(MAKE) --no-print-directory run-top TEST=$(test) CFG=small TOP_JOBS=$(GATES_JOBS) TOP_SMALL_CFLAGS=$(GATES_CFLAGS) \
	    TOP_BUILD=$(GATES_RUN)/top TOP_RTL_SRC="$(GATES_TOP_SRC)" || status=1;) \
	exit $$status

# Icarus from unknown state, one bench per block
gates-reset: $(GATES_SIM_NETLISTS)
	@status=0; \
	$(MAKE) --no-print-directory gates-missing || status=1; \
	$(foreach block,$(GATES_PRESENT), \
	  dir=$(GATES_RUN)/reset/$(block); mkdir -p $$dir; \
	  if iverilog -g2012 -o $$dir/sim -s $(block)_reset_tb syn/gates/tb/rvm_gates_reset_seq.sv \
	       syn/gates/tb/rvm_gates_known.sv syn/gates/tb/$(block)_reset_tb.sv \
	       $(GATES_RUN)/netlist/$(block).v $(GATES_CELL_MODELS) $(GATES_MACRO_MODELS) > $$dir/build.log 2>&1 \
	     && vvp -n $$dir/sim > $$dir/run.log 2>&1 && grep -q "^reset-x: $(block) PASS" $$dir/run.log; then \
	    grep "^reset-x: $(block) PASS" $$dir/run.log; \
	  else \
	    grep -h -v "sorry: ifnone" $$dir/build.log $$dir/run.log 2>/dev/null | tail -n 20; \
	    echo "reset-x: $(block) FAIL, logs in $$dir"; status=1; \
	  fi;) \
	exit $$status

# make pnr checks the netlists of its blocks after synthesis and after routing
GATES_PNR_STAGES ?= 1_2_yosys 6_final

pnr: pnr-gates

pnr-gates: pnr-layout
	@status=0; \
	for stage in $(GATES_PNR_STAGES); do \
	  $(MAKE) --no-print-directory gates GATES_FROM=pnr GATES_STAGE=$$stage \
	    GATES_BLOCKS="$(patsubst %_block,%,$(PNR_BLOCKS))" || status=1; \
	done; \
	exit $$status
