# line, branch and cover point coverage of the small-configuration top-level tests

COV_DIR := dv/coverage
COV_BUILD ?= $(TOP_BUILD)/coverage
COV_BIND := $(COV_DIR)/rvm_cover_bind.sv
COV_VLT := $(COV_DIR)/rvm_coverage.vlt
COV_EXCLUSIONS := $(COV_DIR)/exclusions.txt
COV_BIN := $(COV_BUILD)/tb_small/Vrvm_tb_top
COV_TARGET := 90

# -O1 because the instrumented build, not the simulations, dominates the run time. The code that
# runs once at start-up (constructors, coverage point setup, initial settle) is compiled without
# optimization, which halves its compile time.
COV_CFLAGS ?= -O1

COV_VFLAGS := $(TOP_VFLAGS) --coverage-line --coverage-user \
  -MAKEFLAGS OPT_FAST=$(COV_CFLAGS) -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=$(COV_CFLAGS)

# the sources are copied first, so that exclusions and annotation read the text that was built
$(COV_BIN): $(TOP_RTL_SRC) $(TOP_TB_DEPS) $(COV_BIND) $(COV_VLT)
	@rm -rf $(COV_BUILD)/src $(COV_BUILD)/tb_small
	@mkdir -p $(COV_BUILD)/src $(COV_BUILD)/tb_small
	@cp --parents $^ $(COV_BUILD)/src/
	@echo "building $@"
	@start=$$(date +%s); cd $(COV_BUILD)/src && $(TOP_VERILATOR) $(COV_VFLAGS) \
	  --Mdir $(abspath $(COV_BUILD))/tb_small -o Vrvm_tb_top $(COV_VLT) $(TOP_RTL_SRC) $(TOP_TB_SRC) $(COV_BIND) \
	  > $(abspath $(COV_BUILD))/tb_small/build.log 2>&1 \
	  || (tail -n 40 $(abspath $(COV_BUILD))/tb_small/build.log; exit 1); \
	times > $(abspath $(COV_BUILD))/tb_small/build.times; \
	echo "coverage: build took $$(( $$(date +%s) - start )) s, user and system cpu $$(tail -n 1 $(abspath $(COV_BUILD))/tb_small/build.times)"

.PHONY: coverage build-coverage

build-coverage: $(COV_BIN)

# The two-SM tests run in test-top, which leaves the stamp. Coverage runs them only when the
# stamp is older than the model or the list, as when it is called alone.
$(COV_BUILD)/small.stamp: $(COV_BIN) $(TOP_TEST_LIST)
	-@$(MAKE) --no-print-directory test-top TOP_CONFIGS=small > $(COV_BUILD)/test-top.log 2>&1

coverage: $(COV_BUILD)/small.stamp
	@rm -rf $(COV_BUILD)/annotated $(COV_BUILD)/merged.dat
	@grep -v '^\s*#' $(TOP_TEST_LIST) | awk '$$2 == "small"' > $(COV_BUILD)/tests.txt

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
	done < $(COV_BUILD)/tests.txt; \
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
	if [ "$$status" != 0 ]; then echo "coverage: a test failed"; fi; \
	[ "$$summary" = 0 ] && [ "$$status" = 0 ]
