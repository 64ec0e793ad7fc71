L2_BUILD := $(BUILD)/l2
L2_TOP   := rvm_l2_tb
L2_SRCS  := rtl/rvm_pkg.sv rtl/rvm_l2_pkg.sv rtl/rvm_l2_decide_request.sv rtl/rvm_l2_decide_lock.sv rtl/rvm_l2_decide_install.sv rtl/rvm_l2_decide_sweep.sv rtl/rvm_l2_decide_scrub.sv rtl/rvm_l2_decide.sv rtl/rvm_fifo.sv rtl/rvm_sram_pkg.sv rtl/rvm_sram_fault.sv rtl/rvm_sram_1p.sv rtl/rvm_sram_1r1w.sv \
            rtl/rvm_secded_enc.sv rtl/rvm_secded_dec.sv rtl/rvm_l2_ecc.sv rtl/rvm_l2_tag.sv \
            rtl/rvm_l2_data.sv rtl/rvm_l2_line_buffer.sv rtl/rvm_l2_mshr_table.sv rtl/rvm_l2_mshr_fill.sv rtl/rvm_l2_mshr_written.sv rtl/rvm_l2_mshr.sv rtl/rvm_l2_wbuf.sv rtl/rvm_l2_replay.sv \
            rtl/rvm_l2_rsp.sv rtl/rvm_l2_errq.sv rtl/rvm_l2_atomic_fp_pkg.sv rtl/rvm_l2_atomic_fadd.sv rtl/rvm_l2_atomic.sv rtl/rvm_l2_issue.sv rtl/rvm_l2_lock.sv rtl/rvm_l2_amo_path.sv rtl/rvm_l2_sweep.sv rtl/rvm_l2_scrub.sv \
            rtl/rvm_l2_update.sv rtl/rvm_l2_result.sv rtl/rvm_l2_events.sv rtl/rvm_l2_drain.sv rtl/rvm_l2_slice.sv \
            dv/l2/rvm_l2_tb_pkg.sv dv/l2/rvm_l2_tb.sv
L2_SEEDS := 1 2 3
L2_BIN   := $(L2_BUILD)/obj/$(L2_TOP)

# the slice is large and the runs are short, so its c++ is built with light optimization.
# Warnings do not stop this build (-Wno-fatal) because the lint target checks the rtl.

.PHONY: build-l2 test-l2

build-l2: $(L2_BIN)

$(L2_BIN): $(L2_SRCS) $(wildcard dv/l2/*.svh) dv/l2/l2.mk
	@mkdir -p $(L2_BUILD)
	verilator --binary --timing --assert -Wno-fatal \
	  --x-initial unique --x-assign unique --build-jobs $(JOBS) $(MUTANT_SPLIT) -Idv/l2 \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  -Mdir $(L2_BUILD)/obj --top-module $(L2_TOP) -o $(L2_TOP) $(L2_SRCS) \
	  > $(L2_BUILD)/build.log 2>&1 || { tail -40 $(L2_BUILD)/build.log; exit 1; }

test-l2: $(L2_BIN)
	@passed=0; failed=0; \
	for seed in $(L2_SEEDS); do \
	  $(L2_BUILD)/obj/$(L2_TOP) +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	    > $(L2_BUILD)/sim_$$seed.log 2>&1; \
	  if grep -q '^1 passed, 0 failed$$' $(L2_BUILD)/sim_$$seed.log; then passed=$$((passed+1)); \
	  else failed=$$((failed+1)); tail -20 $(L2_BUILD)/sim_$$seed.log; fi; \
	  grep 'l2 slice test' $(L2_BUILD)/sim_$$seed.log; \
	  [ -z "$(STOP_AT_FAILURE)" ] || [ $$failed = 0 ] || break; \
	done; \
	echo "l2: $$passed passed, $$failed failed"; test $$failed -eq 0
