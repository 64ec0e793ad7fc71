CSR_BUILD := $(BUILD)/csr
CSR_SEEDS := 1 2 3

ERRQ_SRCS := rtl/rvm_pkg.sv rtl/rvm_fifo.sv rtl/rvm_l2_errq.sv dv/csr/rvm_l2_errq_tb.sv

.PHONY: build-errq test-errq

# four sources as in the slice before the per-sector data sources, and seven, which is not a power of two
ERRQ_SIZES := 4 7

ERRQ_BINS := $(foreach sources,$(ERRQ_SIZES),$(CSR_BUILD)/errq$(sources)/rvm_l2_errq_tb)

build-errq: $(ERRQ_BINS)

$(CSR_BUILD)/errq%/rvm_l2_errq_tb: $(ERRQ_SRCS) dv/csr/csr.mk
	@mkdir -p $(CSR_BUILD)/errq$*
	verilator --binary --timing --assert -Wno-fatal \
	  --x-initial unique --x-assign unique --build-jobs $(JOBS) $(MUTANT_SPLIT) -GSources=$* \
	  -Mdir $(CSR_BUILD)/errq$* --top-module rvm_l2_errq_tb -o rvm_l2_errq_tb $(ERRQ_SRCS) \
	  > $(CSR_BUILD)/errq$*/build.log 2>&1 || { tail -40 $(CSR_BUILD)/errq$*/build.log; exit 1; }

# error-record backpressure: every record is delivered in source order or counted as dropped
test-errq: $(ERRQ_BINS)
	@passed=0; failed=0; \
	for sources in $(ERRQ_SIZES); do \
	  for seed in $(CSR_SEEDS); do \
	    log=$(CSR_BUILD)/errq$$sources/sim_$$seed.log; \
	    timeout 300 $(CSR_BUILD)/errq$$sources/rvm_l2_errq_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	      +seed=$$seed > $$log 2>&1; \
	    if grep -q '^errq: 1 passed, 0 failed$$' $$log; then passed=$$((passed+1)); \
	    else failed=$$((failed+1)); tail -20 $$log; fi; \
	    [ -z "$(STOP_AT_FAILURE)" ] || [ $$failed = 0 ] || break 2; \
	  done; \
	done; \
	echo "test-errq: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

CSR_SRCS := rtl/rvm_pkg.sv rtl/rvm_fifo.sv rtl/rvm_csr_counters.sv rtl/rvm_csr.sv rtl/rvm_err_log.sv \
  rtl/rvm_maint.sv dv/csr/rvm_csr_tb.sv

.PHONY: build-csr test-csr

# the default configuration of 16 SMs, and the two-SM one
CSR_SIZES := full small

CSR_BINS := $(foreach size,$(CSR_SIZES),$(CSR_BUILD)/$(size)/rvm_csr_tb)

build-csr: $(CSR_BINS)

$(CSR_BUILD)/%/rvm_csr_tb: $(CSR_SRCS) dv/csr/csr.mk
	@mkdir -p $(CSR_BUILD)/$*
	verilator --binary --timing --assert -Wno-fatal \
	  --x-initial unique --x-assign unique --build-jobs $(JOBS) -GSmall=$(if $(filter small,$*),1,0) \
	  -Mdir $(CSR_BUILD)/$* --top-module rvm_csr_tb -o rvm_csr_tb $(CSR_SRCS) \
	  > $(CSR_BUILD)/$*/build.log 2>&1 || { tail -40 $(CSR_BUILD)/$*/build.log; exit 1; }

# registers, maintenance sequence against l1 and slice models, mode applies against an l1 model,
# event counters and source drops
test-csr: $(CSR_BINS)
	@passed=0; failed=0; \
	for size in $(CSR_SIZES); do \
	  for seed in $(CSR_SEEDS); do \
	    log=$(CSR_BUILD)/$$size/sim_$$seed.log; \
	    timeout 300 $(CSR_BUILD)/$$size/rvm_csr_tb +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	      > $$log 2>&1; \
	    if grep -q '^csr: 1 passed, 0 failed$$' $$log; then passed=$$((passed+1)); \
	    else failed=$$((failed+1)); tail -20 $$log; fi; \
	  done; \
	done; \
	echo "test-csr: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
