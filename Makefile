SHELL := /bin/bash
export TMPDIR := /tmp

RTL_F     := rtl/rvm_mss.f
SMALL_TOP := syn/rvm_mss_small.sv
BUILD     := build

# Verilator builds compile through ccache when it is installed, because the mutant copies, the
# coverage model and rebuilds share most of their generated C++
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# ccache hashes the locale variables, and python3 sets LC_CTYPE=C.UTF-8 for the builds it starts
# when the locale is C, as under env -i. The locale is fixed here so that the mutant copies, which
# dv/mutants/run.py builds, hit the objects of the design builds.
export LC_ALL := C
unexport LANG LC_CTYPE LC_MESSAGES

# every parallel build or pool takes its width from here
JOBS ?= $(shell nproc)

# The benches that mutants are run against are generated as many small C++ files, never
# grouped by the job count. A mutant then changes two or three of them, and its copy takes
# the objects of the others from ccache whatever JOBS it was built with.
#
# -fno-dfg keeps the model's class header the same when a mutant ties a signal to a constant.
# The DFG pass otherwise folds the constant and removes the variables it reaches, and since every
# generated file includes that header, the copy of such a mutant compiled its whole bench again.
MUTANT_SPLIT := --output-groups 0 --output-split 5000 -fno-dfg

# waiver: assertions sample rst_n in `disable iff` while the flops use it as an asynchronous reset
VERILATOR_LINT := verilator --lint-only -Wall -Wno-SYNCASYNCNET

.PHONY: all check lint test elab mutants clean

all: check

# The steps run one after the other and each fills the machine by itself, so the check never
# runs more than JOBS processes at once. Lint and elaboration are single-threaded and share one
# step. Every step reports before the check fails.
CHECK_STEPS := "-j $(JOBS) -O lint elab" formal formal-sva test coverage check-port-assertions \
  mutants

check:
	@status=0; \
	for step in $(CHECK_STEPS); do \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory -k $$step || status=1; \
	  times > $(BUILD)/check.times; \
	  echo "check: $${step##* } took $$(( $$(date +%s) - start )) s, user and system cpu so far $$(tail -n 1 $(BUILD)/check.times)"; \
	done; \
	exit $$status

# the four lint runs are independent, so under make -j the full-size Verilator run sets the time
LINT_RUNS := verilator-full verilator-small slang-full slang-small

.PHONY: $(addprefix lint-,$(LINT_RUNS))

lint: $(addprefix lint-,$(LINT_RUNS))

lint-verilator-full:
	$(VERILATOR_LINT) -f $(RTL_F) --top-module rvm_mss

lint-verilator-small:
	$(VERILATOR_LINT) -f $(RTL_F) $(SMALL_TOP) --top-module rvm_mss_small

lint-slang-full:
	slang --quiet -f $(RTL_F) --top rvm_mss

lint-slang-small:
	slang --quiet -f $(RTL_F) $(SMALL_TOP) --top rvm_mss_small

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log syn/elab.ys
	@echo "elab: passed"

test: test-xbar test-atomic test-sram test-coalescer test-l1 test-l2 test-errq test-err-log test-csr test-top

include dv/xbar/xbar.mk
include dv/atomic/atomic.mk
include dv/sram/sram.mk
include dv/coalescer/coalescer.mk
include dv/l2/l2.mk
include dv/csr/csr.mk
include dv/err_log/err_log.mk
include dv/l1/l1.mk
include dv/top.mk
include dv/model/model.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk
include syn/synth.mk
include syn/pnr.mk
include syn/gates.mk

# one mutant per job, each built and run single-threaded
MUTANT_JOBS ?= $(JOBS)

# MUTANT_ROWS names rows to run alone, for example MUTANT_ROWS="M06 M31"
mutants:
	MUTANT_JOBS=$(MUTANT_JOBS) python3 dv/mutants/run.py $(MUTANT_ROWS)

clean:
	rm -rf $(BUILD)
