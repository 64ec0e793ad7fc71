XBAR_BUILD := build/xbar
XBAR_RTL := rtl/rvm_pkg.sv rtl/rvm_sram_pkg.sv rtl/rvm_sram_fault.sv rtl/rvm_sram_1r1w.sv rtl/rvm_age_arb.sv rtl/rvm_xbar_voq.sv \
	rtl/rvm_xbar_alloc.sv rtl/rvm_xbar_net.sv rtl/rvm_xbar.sv
XBAR_TB := dv/xbar/rvm_xbar_tb_pkg.sv dv/xbar/rvm_xbar_bench.sv dv/xbar/rvm_xbar_tb.sv

# waivers: SYNCASYNCNET because assertions sample rst_n in disable iff, UNUSEDPARAM for
# package constants no crossbar file uses, DECLFILENAME because the testbench package holds
# several classes, UNUSEDSIGNAL for testbench indices passed as int and random padding bits;
# a low unroll count keeps the generated C++ small and the build short
XBAR_VFLAGS := --binary --timing --assert -Wall -Wno-SYNCASYNCNET -Wno-UNUSEDPARAM \
	-Wno-DECLFILENAME -Wno-UNUSEDSIGNAL \
	--x-assign unique --x-initial unique --top-module rvm_xbar_tb \
	--unroll-count 4 -CFLAGS -O1 -j $(JOBS)

.PHONY: test-xbar build-xbar

$(XBAR_BUILD)/Vrvm_xbar_tb: $(XBAR_RTL) $(XBAR_TB) dv/xbar/xbar.mk
	mkdir -p $(XBAR_BUILD)
	verilator $(XBAR_VFLAGS) --Mdir $(XBAR_BUILD)/obj -o ../Vrvm_xbar_tb $(XBAR_RTL) $(XBAR_TB)

build-xbar: $(XBAR_BUILD)/Vrvm_xbar_tb

test-xbar: $(XBAR_BUILD)/Vrvm_xbar_tb
	$(XBAR_BUILD)/Vrvm_xbar_tb +verilator+rand+reset+2 +verilator+seed+7
