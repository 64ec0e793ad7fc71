GATES_BUILD  := $(BUILD)/gates
GATES_BLOCKS ?= rvm_err_log rvm_csr rvm_mem_port rvm_l2_atomic
GATES_JOBS   ?= 2

# Netlists come from the layout flow (GATES_FROM=pnr, GATES_STAGE=1_2_yosys or 6_final) or are
# mapped here by Yosys from the same block wrappers (GATES_FROM=yosys). A block whose netlist is
# missing fails its checks, and the other blocks are still checked.
GATES_FROM        ?= yosys
GATES_STAGE       ?= 6_final
GATES_PNR_RESULTS ?= $(BUILD)/pnr/results/asap7
GATES_RUN         := $(GATES_BUILD)/$(if $(filter pnr,$(GATES_FROM)),$(GATES_STAGE),yosys)

gates_netlist = $(if $(filter pnr,$(GATES_FROM)),$(GATES_PNR_RESULTS)/$(1)_block/base/$(GATES_STAGE).v,$(GATES_BUILD)/yosys/$(1)_block.v)
GATES_NETLISTS := $(foreach block,$(GATES_BLOCKS),$(call gates_netlist,$(block)))

GATES_CELLS       := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATES_CELL_MODELS := $(sort $(wildcard $(GATES_CELLS)/asap7sc7p5t_*RVT*.v)) $(GATES_CELLS)/empty.v

# top-level tests run on the two-SM model with one block's netlist in place of its RTL
GATES_TESTS_rvm_err_log   := err_storm
GATES_TESTS_rvm_csr       := csr_regs irq_sources
GATES_TESTS_rvm_mem_port  := random port_sector_limit
GATES_TESTS_rvm_l2_atomic := atomics random_atomics

gates_top_src = $(filter-out rtl/$(1).sv,$(shell cat $(RTL_F))) syn/gates/shell/$(1).sv \
  $(call gates_netlist,$(1)) $(GATES_CELL_MODELS)

.PHONY: gates gates-top gates-reset pnr-gates

gates: gates-reset gates-top

$(GATES_BUILD)/yosys/%_block.v: syn/pnr/%_block.sv syn/gates/synth.tcl $(shell cat $(RTL_F)) \
    $(foreach lib,$(ASAP7_CELLS),$(SYNTH_BUILD)/lib/$(lib).lib)
	@mkdir -p $(@D)
	@echo "gates: mapping $*_block"
	@GATES_TOP=$*_block GATES_WRAPPER=$< GATES_NETLIST=$@ \
	GATES_CELL_LIBS="$(foreach lib,$(ASAP7_CELLS),$(SYNTH_BUILD)/lib/$(lib).lib)" \
	GATES_DFF_LIB=$(ASAP7_LIB)/$(ASAP7_DFF).lib \
	  yosys -q -l $(@D)/$*_block.log -c syn/gates/synth.tcl > /dev/null

# every block and test is tried, and the summary fails if any of them did not pass
gates-top: $(if $(filter yosys,$(GATES_FROM)),$(GATES_NETLISTS))
	@status=0; \
	$(foreach block,$(GATES_BLOCKS), \
	  echo "gates-top: $(block) from $(call gates_netlist,$(block))"; \
	  if [ ! -f $(call gates_netlist,$(block)) ]; then \
	    echo "gates-top: $(block) FAIL, no netlist"; status=1; \
	  else \
	    $(if $(GATES_TESTS_$(block)),,echo "gates-top: $(block) FAIL, no test named"; status=1;) \
	    $(foreach test,$(GATES_TESTS_$(block)), \
	      $(MAKE) --no-print-directory run-top TEST=$(test) CFG=small TOP_JOBS=$(GATES_JOBS) \
	        TOP_BUILD=$(GATES_RUN)/$(block) TOP_RTL_SRC="$(call gates_top_src,$(block))" || status=1;) \
	  fi;) \
	exit $$status

# Icarus from unknown state, one bench per block
gates-reset: $(if $(filter yosys,$(GATES_FROM)),$(GATES_NETLISTS))
	@status=0; \
	$(foreach block,$(GATES_BLOCKS), \
	  dir=$(GATES_RUN)/$(block)/reset; mkdir -p $$dir; \
	  if iverilog -g2012 -o $$dir/sim -s $(block)_reset_tb syn/gates/tb/rvm_gates_reset_seq.sv \
	       syn/gates/tb/rvm_gates_known.sv syn/gates/tb/$(block)_reset_tb.sv \
	       $(call gates_netlist,$(block)) $(GATES_CELL_MODELS) > $$dir/build.log 2>&1 \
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
	  $(MAKE) --no-print-directory -k gates GATES_FROM=pnr GATES_STAGE=$$stage \
	    GATES_BLOCKS="$(patsubst %_block,%,$(PNR_BLOCKS))" || status=1; \
	done; \
	exit $$status
