SRAM_BUILD := $(BUILD)/sram
SRAM_TOP   := rvm_sram_tb
SRAM_SRCS  := rtl/asap7/fakeram7_256x256.sv rtl/asap7/fakeram7_256x34.sv rtl/asap7/fakeram7_256x32.sv \
              rtl/asap7/fakeregfile_128x64.sv rtl/asap7/fakeregfile_64x64.sv \
              rtl/asap7/fakeregfile_32x46.sv rtl/rvm_sram_1p_array.sv rtl/rvm_sram_1r1w_array.sv \
              rtl/rvm_sram_pkg.sv rtl/rvm_sram_fault.sv rtl/rvm_sram_1p.sv rtl/rvm_sram_1r1w.sv dv/sram/rvm_sram_1p_check.sv \
              dv/sram/rvm_sram_1r1w_check.sv dv/sram/rvm_sram_tb.sv

# the wrappers are built with their macro tiling, which the rest of simulation does not use, and
# with -Wall so the tiling is linted too (the testbench drives its stimulus with blocking writes)
.PHONY: test-sram

test-sram:
	@mkdir -p $(SRAM_BUILD)
	verilator --binary --timing --assert -Wall -Wno-BLKSEQ \
	  +define+RVM_SRAM_MACROS -Mdir $(SRAM_BUILD)/obj --top-module $(SRAM_TOP) -o $(SRAM_TOP) \
	  $(SRAM_SRCS) > $(SRAM_BUILD)/build.log 2>&1 || { tail -40 $(SRAM_BUILD)/build.log; exit 1; }
	$(SRAM_BUILD)/obj/$(SRAM_TOP) +seed=11 | tee $(SRAM_BUILD)/sim.log
	@grep -q '^sram: [1-9][0-9]* passed, 0 failed$$' $(SRAM_BUILD)/sim.log
