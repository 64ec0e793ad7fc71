L1_TB_DIR := dv/l1
L1_TB_OUT := $(BUILD)/l1
L1_TB_SRC := rtl/rvm_pkg.sv rtl/rvm_l1_pipe_pkg.sv rtl/rvm_sram_pkg.sv rtl/rvm_sram_fault.sv rtl/rvm_sram_1p.sv rtl/rvm_sram_1r1w.sv rtl/rvm_fifo.sv rtl/rvm_l1_queue.sv rtl/rvm_l1_banks.sv \
             rtl/rvm_l1_tags.sv rtl/rvm_l1_shared.sv rtl/rvm_l1_shared_ctrl.sv rtl/rvm_l1_shared_lanes.sv \
             rtl/rvm_l1_shared_plan.sv rtl/rvm_l1_mshr.sv rtl/rvm_l1_sender.sv \
             rtl/rvm_l1_decide.sv rtl/rvm_l1_access.sv rtl/rvm_l1_hold.sv rtl/rvm_l1_admit.sv rtl/rvm_l1_pass_stage.sv rtl/rvm_l1_bank_stage.sv rtl/rvm_l1_pipe.sv $(L1_TB_DIR)/tb_l1_core.sv

# the bench drives the pipeline's structs as plain data, so lint and style warnings of the
# bench are not findings of the rtl, which the lint target checks
L1_TB_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O1 -j $(JOBS) \
                $(MUTANT_SPLIT) -I$(L1_TB_DIR) \
                --top-module tb_l1_core -Mdir $(L1_TB_OUT)/obj

.PHONY: build-l1 test-l1

build-l1: $(L1_TB_OUT)/obj/Vtb_l1_core

$(L1_TB_OUT)/obj/Vtb_l1_core: $(L1_TB_SRC) $(L1_TB_DIR)/tb_l1_wiring.svh dv/l1/l1.mk
	@mkdir -p $(L1_TB_OUT)
	verilator $(L1_TB_VFLAGS) $(L1_TB_SRC) > $(L1_TB_OUT)/build.log 2>&1 || \
	  { tail -30 $(L1_TB_OUT)/build.log; exit 1; }

# the bench's own flat l2 model is not reset, so this bench runs from zero initial state; the
# top-level tests cover random initial state
test-l1: $(L1_TB_OUT)/obj/Vtb_l1_core
	@$(L1_TB_OUT)/obj/Vtb_l1_core > $(L1_TB_OUT)/run.log 2>&1; rc=$$?; \
	tail -n 3 $(L1_TB_OUT)/run.log; \
	if [ $$rc = 0 ] && grep -q '^1 passed, 0 failed' $(L1_TB_OUT)/run.log; then echo "test-l1: 1 passed, 0 failed"; \
	else echo "test-l1: 0 passed, 1 failed (log $(L1_TB_OUT)/run.log)"; exit 1; fi
