COALESCER_DIR   := dv/coalescer
COALESCER_OUT   := $(BUILD)/coalescer
# one run per entry, name:plusargs. Seeds 11 and 12 keep the sm response port ready, so the release latency
# bound is checked on every release. Streams 1 and 2 measure line requests per cycle. Seeds 31 and 32 reset
# the unit in mid traffic. Runs directed41 and directed42 play the fence script, in which DEV and SYS
# acquires also arrive with the warp's read counter already at zero. Run pass43 sends fences past line
# requests of other warps that the pipeline does not take, and burst44 completes all 48 warps together.
# Run skid45 offers fences while the skid register holds a stalled line request and while a malformed
# fence waits, and each must be taken in the cycle it is offered.
COALESCER_RUNS := s1:+seed=1 s2:+seed=2 s3:+seed=3 s4:+seed=4 s5:+seed=5 s6:+seed=6 s7:+seed=7 s8:+seed=8 \
                  s11:+seed=11,+rsp_always=1 s12:+seed=12,+rsp_always=1 \
                  stream1:+seed=21,+stream=1,+requests=400 stream2:+seed=21,+stream=2,+requests=400 \
                  reset31:+seed=31,+reset_at=777 reset32:+seed=32,+reset_at=3000 \
                  directed41:+seed=41,+directed=1 directed42:+seed=42,+directed=1 \
                  pass43:+seed=43,+directed=2 burst44:+seed=44,+directed=3 skid45:+seed=45,+directed=4
COALESCER_SRC   := rtl/rvm_pkg.sv rtl/rvm_fifo.sv rtl/rvm_sram_pkg.sv rtl/rvm_sram_fault.sv rtl/rvm_sram_1r1w.sv \
                   rtl/rvm_l1_queue.sv rtl/rvm_coalescer_pkg.sv rtl/rvm_coalescer.sv \
                   rtl/rvm_coalescer_ctrl.sv rtl/rvm_coalescer_bytes.sv rtl/rvm_l1_rsp.sv rtl/rvm_l1_scope.sv \
                   $(COALESCER_DIR)/tb_coalescer.sv

# the testbench reads the structs as plain packed data, so width warnings of the testbench
# are not lint findings of the rtl
COALESCER_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-WIDTH -Wno-UNUSED \
                    --x-initial unique --x-assign unique -O2 -j $(JOBS) $(MUTANT_SPLIT) \
                    --top-module tb_coalescer -Mdir $(COALESCER_OUT)/obj

.PHONY: test-coalescer build-coalescer

build-coalescer: $(COALESCER_OUT)/obj/Vtb_coalescer

$(COALESCER_OUT)/obj/Vtb_coalescer: $(COALESCER_SRC) dv/coalescer/coalescer.mk
	@mkdir -p $(COALESCER_OUT)
	verilator $(COALESCER_VFLAGS) $(COALESCER_SRC) > $(COALESCER_OUT)/build.log 2>&1 || \
	  { tail -30 $(COALESCER_OUT)/build.log; exit 1; }

# every run must print its PASS line; a missing line, an assertion or the watchdog fails
test-coalescer: $(COALESCER_OUT)/obj/Vtb_coalescer
	@rc=0; for run in $(COALESCER_RUNS); do \
	  name=$${run%%:*}; args=$$(echo $${run#*:} | tr ',' ' '); \
	  $(COALESCER_OUT)/obj/Vtb_coalescer $$args +verilator+rand+reset+2 > $(COALESCER_OUT)/$$name.log 2>&1; \
	  if grep -q "^PASS tb_coalescer" $(COALESCER_OUT)/$$name.log && \
	     ! grep -qE "^ERROR|%Error|Assertion failed" $(COALESCER_OUT)/$$name.log; then \
	    echo "PASS coalescer $$name $$(grep -o 'stream .*cycles' $(COALESCER_OUT)/$$name.log)"; \
	  else echo "FAIL coalescer $$name (see $(COALESCER_OUT)/$$name.log)"; rc=1; fi; \
	  [ -z "$(STOP_AT_FAILURE)" ] || [ $$rc = 0 ] || break; \
	done; exit $$rc
