ATOMIC_BUILD := $(BUILD)/atomic
ATOMIC_TOP   := rvm_l2_atomic_tb
ATOMIC_SRCS  := rtl/rvm_pkg.sv rtl/rvm_l2_atomic_fp_pkg.sv rtl/rvm_l2_atomic_fadd.sv \
                rtl/rvm_l2_atomic.sv dv/atomic/rvm_l2_atomic_tb.sv
ATOMIC_VECTORS := dv/tests/cases/fp32_add_vectors.txt
ATOMIC_BIN       := $(ATOMIC_BUILD)/obj/$(ATOMIC_TOP)
ATOMIC_SLICE_BIN := $(ATOMIC_BUILD)/obj_slice/$(ATOMIC_TOP)

# the testbench runs for about a second, so its c++ is built with light optimization to keep the build short

.PHONY: build-atomic test-atomic check-fp32-vectors

# the unit is built at its default forwarding window and at the slice's window of one cycle
build-atomic: $(ATOMIC_BIN) $(ATOMIC_SLICE_BIN)

$(ATOMIC_BIN): $(ATOMIC_SRCS) dv/atomic/atomic.mk
	@mkdir -p $(ATOMIC_BUILD)
	verilator --binary --timing --assert \
	  --x-initial unique --x-assign unique --build-jobs $(JOBS) $(MUTANT_SPLIT) \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  -Mdir $(ATOMIC_BUILD)/obj --top-module $(ATOMIC_TOP) -o $(ATOMIC_TOP) $(ATOMIC_SRCS) \
	  > $(ATOMIC_BUILD)/build.log 2>&1 || { tail -40 $(ATOMIC_BUILD)/build.log; exit 1; }

$(ATOMIC_SLICE_BIN): $(ATOMIC_SRCS) dv/atomic/atomic.mk
	@mkdir -p $(ATOMIC_BUILD)
	verilator --binary --timing --assert \
	  --x-initial unique --x-assign unique --build-jobs $(JOBS) $(MUTANT_SPLIT) \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -GFwdWindow=1 \
	  -Mdir $(ATOMIC_BUILD)/obj_slice --top-module $(ATOMIC_TOP) -o $(ATOMIC_TOP) $(ATOMIC_SRCS) \
	  > $(ATOMIC_BUILD)/build_slice.log 2>&1 || { tail -40 $(ATOMIC_BUILD)/build_slice.log; exit 1; }

test-atomic: build-atomic
	$(ATOMIC_BIN) +verilator+rand+reset+2 +verilator+seed+7 \
	  +vectors=$(ATOMIC_VECTORS) +seed=7 | tee $(ATOMIC_BUILD)/sim.log
	@grep -q '^atomic: [1-9][0-9]* passed, 0 failed$$' $(ATOMIC_BUILD)/sim.log
	$(ATOMIC_SLICE_BIN) +verilator+rand+reset+2 +verilator+seed+7 \
	  +vectors=$(ATOMIC_VECTORS) +seed=7 | tee $(ATOMIC_BUILD)/sim_slice.log
	@grep -q '^atomic: [1-9][0-9]* passed, 0 failed$$' $(ATOMIC_BUILD)/sim_slice.log

# regenerates the committed vectors and fails if they differ, needs softfloatpy
check-fp32-vectors:
	@mkdir -p $(ATOMIC_BUILD)
	python3 dv/atomic/gen_fp32_vectors.py $(ATOMIC_BUILD)/fp32_add_vectors.txt
	diff -q $(ATOMIC_BUILD)/fp32_add_vectors.txt $(ATOMIC_VECTORS)
