ERR_LOG_BUILD := $(BUILD)/err_log
ERR_LOG_SRCS  := rtl/rvm_pkg.sv rtl/rvm_fifo.sv rtl/rvm_err_log.sv dv/err_log/rvm_err_log_tb.sv
ERR_LOG_SEEDS := 1 2 3

.PHONY: build-err-log test-err-log

ERR_LOG_BIN := $(ERR_LOG_BUILD)/rvm_err_log_tb

build-err-log: $(ERR_LOG_BIN)

$(ERR_LOG_BIN): $(ERR_LOG_SRCS) dv/err_log/err_log.mk
	@mkdir -p $(ERR_LOG_BUILD)
	verilator --binary --timing --assert -Wno-fatal \
	  --x-initial unique --x-assign unique --build-jobs $(JOBS) \
	  -Mdir $(ERR_LOG_BUILD) --top-module rvm_err_log_tb -o rvm_err_log_tb $(ERR_LOG_SRCS) \
	  > $(ERR_LOG_BUILD)/build.log 2>&1 || { tail -40 $(ERR_LOG_BUILD)/build.log; exit 1; }

# every record arrives once and in source order, one source or all of them keep one record a cycle
test-err-log: $(ERR_LOG_BIN)
	@passed=0; failed=0; \
	for seed in $(ERR_LOG_SEEDS); do \
	  log=$(ERR_LOG_BUILD)/sim_$$seed.log; \
	  timeout 300 $(ERR_LOG_BUILD)/rvm_err_log_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed > $$log 2>&1; \
	  if grep -q '^err_log: 1 passed, 0 failed$$' $$log; then passed=$$((passed+1)); \
	  else failed=$$((failed+1)); tail -20 $$log; fi; \
	done; \
	echo "test-err-log: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
