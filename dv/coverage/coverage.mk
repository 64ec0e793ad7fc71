# line, branch and cover point coverage of the small-configuration top-level tests

COV_DIR := dv/coverage
COV_BUILD ?= $(TOP_BUILD)/coverage
COV_BIND := $(COV_DIR)/rvm_cover_bind.sv
COV_VLT := $(COV_DIR)/rvm_coverage.vlt
COV_EXCLUSIONS := $(COV_DIR)/exclusions.txt
COV_BIN := $(COV_BUILD)/tb_small/Vrvm_tb_top
COV_TARGET := 90
COV_TEST_TIMEOUT ?= 600

COV_JOBS ?= $(shell nproc)

# -O1 because the instrumented build, not the simulations, dominates the run time
COV_CFLAGS ?= -O1

COV_VFLAGS := $(TOP_VFLAGS) --coverage-line --coverage-user

# the sources are copied first, so that exclusions and annotation read the text that was built
$(COV_BIN): $(TOP_RTL_SRC) $(TOP_TB_DEPS) $(COV_BIND) $(COV_VLT)
	@rm -rf $(COV_BUILD)/src $(COV_BUILD)/tb_small
	@mkdir -p $(COV_BUILD)/src $(COV_BUILD)/tb_small
	@cp --parents $^ $(COV_BUILD)/src/
	@echo "building $@"
	@start=$$(date +%s); cd $(COV_BUILD)/src && $(TOP_VERILATOR) $(COV_VFLAGS) -CFLAGS $(COV_CFLAGS) \
	  --Mdir $(abspath $(COV_BUILD))/tb_small -o Vrvm_tb_top $(COV_VLT) $(TOP_RTL_SRC) $(TOP_TB_SRC) $(COV_BIND) \
	  > $(abspath $(COV_BUILD))/tb_small/build.log 2>&1 \
	  || (tail -n 40 $(abspath $(COV_BUILD))/tb_small/build.log; exit 1); \
	echo "coverage: build took $$(( $$(date +%s) - start )) s"

.PHONY: coverage build-coverage

build-coverage: $(COV_BIN)

coverage: $(COV_BIN)
	@rm -rf $(COV_BUILD)/logs $(COV_BUILD)/data $(COV_BUILD)/annotated $(COV_BUILD)/merged.dat
	@mkdir -p $(COV_BUILD)/logs $(COV_BUILD)/data
	@date -u '+coverage: run started %Y-%m-%d %H:%M UTC'
	@date +%s > $(COV_BUILD)/logs/start

	@# small-configuration lines of the list, read once: name, configuration, seed, extra plusargs
	@grep -v '^\s*#' $(TOP_TEST_LIST) | awk '$$2 == "small"' > $(COV_BUILD)/logs/tests.txt

	@# longest first, by the times of the last run, so that no long test starts last
	@touch $(COV_BUILD)/durations.txt
	@awk 'FILENAME == ARGV[1] { time[$$2] = $$1; next } { print (($$1 in time) ? time[$$1] : 100000), $$0 }' \
	  $(COV_BUILD)/durations.txt $(COV_BUILD)/logs/tests.txt | sort -s -k1,1nr | cut -d' ' -f2- | \
	  xargs -P $(COV_JOBS) -L 1 sh -c 'log=$(COV_BUILD)/logs/$$0.log; start=$$(date +%s); \
	    timeout $(COV_TEST_TIMEOUT) $(COV_BIN) +test=$$0 +seed=$$2 +verilator+seed+$$2 +verilator+rand+reset+2 \
	      +verilator+coverage+file+$(COV_BUILD)/data/$$0.dat $$3 $$4 $$5 > $$log 2>&1; echo $$? > $$log.rc; \
	    echo $$(( $$(date +%s) - start )) > $$log.time'
	@while read name rest; do \
	  echo "$$(cat $(COV_BUILD)/logs/$$name.log.time 2>/dev/null || echo 100000) $$name"; \
	done < $(COV_BUILD)/logs/tests.txt > $(COV_BUILD)/durations.txt

	@# data of a failed test is left out of the merge
	@status=0; count=0; \
	while read name cfg seed rest; do \
	  [ -n "$$name" ] || continue; \
	  count=$$((count+1)); \
	  log=$(COV_BUILD)/logs/$$name.log; \
	  rc=$$(cat $$log.rc 2>/dev/null || echo missing); \
	  if [ "$$rc" = 0 ] && grep -q "^test-top: $$name PASS" $$log && [ -s $(COV_BUILD)/data/$$name.dat ]; then \
	    echo "PASS $$name (seed $$seed)"; \
	  else \
	    rm -f $(COV_BUILD)/data/$$name.dat; \
	    if awk -v n=$$name '$$1 == n && $$2 != "full" { found = 1 } END { exit !found }' $(TOP_KNOWN_FAILURES) 2>/dev/null; then \
	      echo "KNOWN FAIL $$name (seed $$seed, exit $$rc), data not merged"; \
	    else \
	      echo "FAIL $$name (seed $$seed, exit $$rc), data not merged, log $$log"; status=1; \
	    fi; \
	  fi; \
	done < $(COV_BUILD)/logs/tests.txt; \
	merged=$$(ls $(COV_BUILD)/data/*.dat 2>/dev/null | wc -l); \
	echo "coverage: data of $$merged of $$count small-configuration tests merged"; \
	if [ "$$merged" = 0 ]; then echo "coverage: no coverage data"; exit 1; fi; \
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_BUILD)/data/*.dat || exit 1; \
	(cd $(COV_BUILD)/src && verilator_coverage --annotate ../annotated ../merged.dat > /dev/null) || exit 1; \
	python3 $(COV_DIR)/coverage_summary.py $(COV_BUILD)/merged.dat --exclusions $(COV_EXCLUSIONS) \
	  --root $(COV_BUILD)/src --bind $(COV_BIND) --target $(COV_TARGET) --known-misses $(COV_DIR)/known_misses.txt --uncovered $(COV_BUILD)/uncovered.txt --tests $(COV_BUILD)/data/*.dat \
	  | tee $(COV_BUILD)/report.txt; \
	summary=$${PIPESTATUS[0]}; \
	date -u '+coverage: measured %Y-%m-%d %H:%M UTC' | tee -a $(COV_BUILD)/report.txt; \
	echo "coverage: tests and merge took $$(( $$(date +%s) - $$(cat $(COV_BUILD)/logs/start) )) s"; \
	if [ "$$status" != 0 ]; then echo "coverage: a test failed"; fi; \
	[ "$$summary" = 0 ] && [ "$$status" = 0 ]
