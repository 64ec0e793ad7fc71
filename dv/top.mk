# top-level testbench: small and full configurations under Verilator

TOP_TB_SRC := dv/tb/rvm_tb_pkg.sv dv/tb/rvm_tb_top.sv
TOP_RTL_F ?= rtl/rvm_mss.f
TOP_RTL_SRC ?= $(shell cat $(TOP_RTL_F))
TOP_TEST_LIST := dv/tests/cases/top_tests.txt
TOP_KNOWN_FAILURES := dv/tests/known_failures.txt
TOP_TEST_TIMEOUT ?= 900
TOP_BUILD ?= build
TOP_JOBS ?= 4
TOP_VERILATOR ?= verilator
TOP_DEFINES ?=

# waivers of the testbench build, the RTL itself is linted by the lint target:
#   -Wno-fatal: an RTL warning must not stop a simulation build
#   -Wno-lint -Wno-style: the testbench classes are not held to RTL lint rules
#   -Wno-UNOPTFLAT: unpacked arrays of structs at the top look like loops to the scheduler
#   -Wno-TIMESCALEMOD: RTL files carry no timescale, --timescale supplies it
# -fno-inline keeps one copy of each module's code, without it the full configuration does not build in time
# random initial state: --x-initial unique here and +verilator+rand+reset+2 at run time
TOP_VFLAGS := --binary --timing --assert -O3 --x-initial unique --x-assign unique -j 4 \
  --top-module rvm_tb_top --timescale 1ns/100ps -fno-inline \
  -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT -Wno-TIMESCALEMOD $(TOP_DEFINES)

# the full configuration is about ten times the C++ of the small one, so it is compiled with less optimization
TOP_SMALL_CFLAGS ?= -O2
TOP_FULL_CFLAGS ?= -O1

TOP_SMALL_BIN := $(TOP_BUILD)/tb_small/Vrvm_tb_top
TOP_FULL_BIN := $(TOP_BUILD)/tb_full/Vrvm_tb_top

$(TOP_SMALL_BIN): $(TOP_RTL_SRC) $(TOP_TB_SRC)
	@mkdir -p $(TOP_BUILD)/tb_small
	@echo "building $@"
	@$(TOP_VERILATOR) $(TOP_VFLAGS) -CFLAGS $(TOP_SMALL_CFLAGS) --Mdir $(TOP_BUILD)/tb_small -o Vrvm_tb_top \
	  $(TOP_RTL_SRC) $(TOP_TB_SRC) > $(TOP_BUILD)/tb_small/build.log 2>&1 \
	  || (tail -n 40 $(TOP_BUILD)/tb_small/build.log; exit 1)

$(TOP_FULL_BIN): $(TOP_RTL_SRC) $(TOP_TB_SRC)
	@mkdir -p $(TOP_BUILD)/tb_full
	@echo "building $@"
	@$(TOP_VERILATOR) $(TOP_VFLAGS) -CFLAGS $(TOP_FULL_CFLAGS) +define+RVM_TB_FULL --Mdir $(TOP_BUILD)/tb_full \
	  -o Vrvm_tb_top $(TOP_RTL_SRC) $(TOP_TB_SRC) > $(TOP_BUILD)/tb_full/build.log 2>&1 \
	  || (tail -n 40 $(TOP_BUILD)/tb_full/build.log; exit 1)

.PHONY: test-top perf-top build-small build-full run-top

build-small: $(TOP_SMALL_BIN)

build-full: $(TOP_FULL_BIN)

# one test of the list: make run-top TEST=name
run-top:
	@line=$$(grep -E "^$(TEST)[[:space:]]" $(TOP_TEST_LIST) | head -n 1); \
	if [ -z "$(TEST)" ] || [ -z "$$line" ]; then echo "run-top: no test '$(TEST)' in $(TOP_TEST_LIST)"; exit 2; fi; \
	set -- $$line; name=$$1; cfg=$$2; seed=$$3; shift 3; \
	$(MAKE) --no-print-directory build-$$cfg || exit 3; \
	mkdir -p $(TOP_BUILD)/tb_$$cfg/logs; log=$(TOP_BUILD)/tb_$$cfg/logs/$$name.log; \
	timeout $(TOP_TEST_TIMEOUT) $(TOP_BUILD)/tb_$$cfg/Vrvm_tb_top +test=$$name +seed=$$seed \
	  +verilator+seed+$$seed +verilator+rand+reset+2 "$$@" > $$log 2>&1; rc=$$?; \
	grep -E '^(release latency|L2-hit throughput|streaming reads):' $$log; \
	if [ $$rc = 0 ] && grep -q "^test-top: $$name PASS" $$log; then echo "PASS $$name"; \
	else tail -n 20 $$log; echo "FAIL $$name (exit $$rc), log $$log"; exit 1; fi

# each list line: name, configuration (small or full), seed, extra plusargs
# the 16-SM model takes longer to build than a test run may last, so test-top builds only the
# two-SM model and reports every full-configuration test as not run; perf-top builds and runs them
test-top: TOP_CONFIGS ?= small
perf-top: TOP_CONFIGS ?= full

test-top perf-top:
	@$(MAKE) --no-print-directory $(addprefix build-,$(TOP_CONFIGS))
	@mkdir -p $(TOP_BUILD)/tb_small/logs $(TOP_BUILD)/tb_full/logs
	@grep -v '^\s*#' $(TOP_TEST_LIST) | grep -v '^\s*$$' | \
	  xargs -P $(TOP_JOBS) -L 1 sh -c 'name=$$0; cfg=$$1; seed=$$2; shift 2; \
	    log=$(TOP_BUILD)/tb_$$cfg/logs/$$name.log; rm -f $$log.rc; \
	    case " $(TOP_CONFIGS) " in *" $$cfg "*) ;; *) echo "not run: the $$cfg model is built by perf-top" > $$log; exit 0;; esac; \
	    timeout $(TOP_TEST_TIMEOUT) $(TOP_BUILD)/tb_$$cfg/Vrvm_tb_top +test=$$name +seed=$$seed \
	      +verilator+seed+$$seed +verilator+rand+reset+2 "$$@" > $$log 2>&1; \
	    echo $$? > $$log.rc'
	@pass=0; fail=0; status=0; \
	while read name cfg seed rest; do \
	  case "$$name" in ''|'#'*) continue;; esac; \
	  case " $(TOP_CONFIGS) " in *" $$cfg "*) ;; *) [ "$(TOP_CONFIGS)" = full ] && continue;; esac; \
	  log=$(TOP_BUILD)/tb_$$cfg/logs/$$name.log; \
	  rc=$$(cat $$log.rc 2>/dev/null || echo missing); \
	  grep -E '^(release latency|L2-hit throughput|streaming reads):' $$log 2>/dev/null | sed "s/^/  $$name: /"; \
	  if [ "$$rc" = 0 ] && grep -q "^test-top: $$name PASS" $$log; then \
	    pass=$$((pass+1)); echo "PASS $$name ($$cfg, seed $$seed)"; \
	  else \
	    fail=$$((fail+1)); \
	    if grep -qE "^$$name( |$$)" $(TOP_KNOWN_FAILURES) 2>/dev/null; then \
	      reason=$$(grep -E "^$$name( |$$)" $(TOP_KNOWN_FAILURES) | head -n 1 | cut -d' ' -f2-); \
	      echo "KNOWN FAIL $$name ($$cfg, seed $$seed, exit $$rc): $$reason"; \
	    else \
	      echo "FAIL $$name ($$cfg, seed $$seed, exit $$rc), log $$log"; status=1; \
	    fi; \
	  fi; \
	done < $(TOP_TEST_LIST); \
	echo "test-top: $$pass passed, $$fail failed"; \
	exit $$status
