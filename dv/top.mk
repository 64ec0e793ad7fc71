# top-level testbench: small and full configurations under Verilator

TOP_TB_SRC := dv/tb/rvm_tb_pkg.sv dv/tb/rvm_tb_top.sv
# class files reach the build through `include in the package
TOP_TB_DEPS := $(wildcard dv/tb/*.sv)
TOP_RTL_F ?= rtl/rvm_mss.f
TOP_RTL_SRC ?= $(shell cat $(TOP_RTL_F))
TOP_TEST_LIST := dv/tests/cases/top_tests.txt
TOP_KNOWN_FAILURES := dv/tests/known_failures.txt
TOP_TEST_TIMEOUT ?= 900
# the 16-SM random tests run about ten times the work of the two-SM ones
TOP_FULL_TEST_TIMEOUT ?= 3600
TOP_BUILD ?= build
TOP_JOBS ?= $(JOBS)
TOP_VERILATOR ?= verilator
TOP_DEFINES ?=

# waivers of the testbench build, the RTL itself is linted by the lint target:
#   -Wno-fatal: an RTL warning must not stop a simulation build
#   -Wno-lint -Wno-style: the testbench classes are not held to RTL lint rules
#   -Wno-UNOPTFLAT: unpacked arrays of structs at the top look like loops to the scheduler
#   -Wno-TIMESCALEMOD: RTL files carry no timescale, --timescale supplies it
# -fno-inline keeps one copy of each module's code
# random initial state: --x-initial unique here and +verilator+rand+reset+2 at run time
# The generated C++ is compiled as eight files whatever the job count. Verilator otherwise
# groups it by -j, and on two cores the 16-SM model would be compiled as two files that each
# hold half of its code.
TOP_VFLAGS := --binary --timing --assert -O3 --x-initial unique --x-assign unique -j $(TOP_JOBS) --output-groups 8 \
  --top-module rvm_tb_top --timescale 1ns/100ps -fno-inline \
  -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT -Wno-TIMESCALEMOD $(TOP_DEFINES)

# the full configuration is several times the C++ of the small one, so it is compiled with less optimization
TOP_SMALL_CFLAGS ?= -O2
TOP_FULL_CFLAGS ?= -O1

TOP_SMALL_BIN := $(TOP_BUILD)/tb_small/Vrvm_tb_top
TOP_FULL_BIN := $(TOP_BUILD)/tb_full/Vrvm_tb_top

$(TOP_SMALL_BIN): $(TOP_RTL_SRC) $(TOP_TB_DEPS)
	@mkdir -p $(TOP_BUILD)/tb_small
	@echo "building $@"
	@$(TOP_VERILATOR) $(TOP_VFLAGS) -CFLAGS $(TOP_SMALL_CFLAGS) --Mdir $(TOP_BUILD)/tb_small -o Vrvm_tb_top \
	  $(TOP_RTL_SRC) $(TOP_TB_SRC) > $(TOP_BUILD)/tb_small/build.log 2>&1 \
	  || (tail -n 40 $(TOP_BUILD)/tb_small/build.log; exit 1)

# The 16-SM model gets one copy of generated code per instance. Loops are left rolled, which
# cuts the C++ to about a third, and the cold code is compiled without optimization.
# Hierarchical verilation does not help here: Verilator 5.052 compiles a block with parameters
# again into the top model, and every unit instantiated per sm or slice has parameters.
TOP_FULL_DIR := $(TOP_BUILD)/tb_full
TOP_FULL_VFLAGS := $(TOP_VFLAGS) --unroll-count 4 +define+RVM_TB_FULL \
  -MAKEFLAGS OPT_FAST=$(TOP_FULL_CFLAGS) -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=$(TOP_FULL_CFLAGS)

$(TOP_FULL_BIN): $(TOP_RTL_SRC) $(TOP_TB_DEPS)
	@mkdir -p $(TOP_FULL_DIR)
	@echo "building $@"
	@start=$$(date +%s); \
	$(TOP_VERILATOR) $(TOP_FULL_VFLAGS) --Mdir $(TOP_FULL_DIR) -o Vrvm_tb_top \
	  $(TOP_RTL_SRC) $(TOP_TB_SRC) > $(TOP_FULL_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(TOP_FULL_DIR)/build.log; exit 1; }; \
	times > $(TOP_FULL_DIR)/build.times; \
	echo "build-full: $$(( $$(date +%s) - start )) s, user and system cpu $$(tail -n 1 $(TOP_FULL_DIR)/build.times)"

.PHONY: test-top perf-top build-small build-full run-top top-times

build-small: $(TOP_SMALL_BIN)

build-full: $(TOP_FULL_BIN)

# One test of the list: make run-top TEST=name [CFG=small|full]. With RUN_TOP_SMALL_MODEL=coverage
# a two-SM test runs on the coverage model, the one that test-top runs the two-SM lines on.
RUN_TOP_SMALL_MODEL ?= plain

run-top:
	@line=$$(grep -E "^$(TEST)[[:space:]]+$(or $(CFG),[a-z]+)[[:space:]]" $(TOP_TEST_LIST) | head -n 1); \
	if [ -z "$(TEST)" ] || [ -z "$$line" ]; then echo "run-top: no test '$(TEST)' in $(TOP_TEST_LIST)"; exit 2; fi; \
	set -- $$line; name=$$1; cfg=$$2; seed=$$3; shift 3; \
	target=build-$$cfg; dir=$(TOP_BUILD)/tb_$$cfg; bin=$$dir/Vrvm_tb_top; \
	if [ $$cfg = small ] && [ "$(RUN_TOP_SMALL_MODEL)" = coverage ]; then \
	  target=build-coverage; dir=$(COV_BUILD)/run-top; bin=$(COV_BIN); \
	  set -- "$$@" +verilator+coverage+file+$$dir/logs/$$name.dat; \
	fi; \
	$(MAKE) --no-print-directory $$target || exit 3; \
	mkdir -p $$dir/logs; log=$$dir/logs/$$name.log; \
	limit=$(TOP_TEST_TIMEOUT); [ $$cfg = full ] && limit=$(TOP_FULL_TEST_TIMEOUT); \
	timeout $$limit $$bin +test=$$name +seed=$$seed \
	  +verilator+seed+$$seed +verilator+rand+reset+2 "$$@" > $$log 2>&1; rc=$$?; \
	grep -E '^(release latency|L2-hit throughput|streaming reads|load wait):' $$log; \
	if [ $$rc = 0 ] && grep -q "^test-top: $$name PASS" $$log; then echo "PASS $$name ($$cfg)"; \
	else tail -n 20 $$log; echo "FAIL $$name ($$cfg, exit $$rc), log $$log"; exit 1; fi

# Each list line holds a name, a configuration (small or full), a seed and extra plusargs, and a
# name may appear once per configuration. Both models are built, one after the other to bound
# the memory, and every line runs, full-size lines first because they take longest. A line of a
# configuration left out of TOP_CONFIGS is reported as not run and does not count as passed.
# A known-failure line names the test and, for one configuration only, small or full next.
#
# The two-SM lines run on the coverage model and each leaves its coverage data, so that the
# coverage target merges these runs and no two-SM test is built or run twice.
TOP_CONFIGS ?= small full
TOP_SMALL_LOGS = $(COV_BUILD)/logs
TOP_FULL_LOGS = $(TOP_BUILD)/tb_full/logs

test-top:
	@for cfg in $(TOP_CONFIGS); do \
	  case $$cfg in small) target=build-coverage;; *) target=build-$$cfg;; esac; \
	  $(MAKE) --no-print-directory $$target || exit 1; \
	done
	@mkdir -p $(TOP_FULL_LOGS) $(COV_BUILD)
	@case " $(TOP_CONFIGS) " in *" small "*) \
	  rm -rf $(TOP_SMALL_LOGS) $(COV_BUILD)/data $(COV_BUILD)/small.stamp; \
	  mkdir -p $(TOP_SMALL_LOGS) $(COV_BUILD)/data;; esac
	@touch $(COV_BUILD)/durations.txt
	@# full lines first, then the two-SM lines longest first by the times of the last run
	@grep -v '^\s*#' $(TOP_TEST_LIST) | grep -v '^\s*$$' | \
	  awk 'FILENAME == ARGV[1] { time[$$2] = $$1; next } \
	    { print ($$2 == "full" ? 1000000 : (($$1 in time) ? time[$$1] : 100000)), $$0 }' \
	    $(COV_BUILD)/durations.txt - | sort -s -k1,1nr | cut -d' ' -f2- | \
	  xargs -P $(TOP_JOBS) -L 1 sh -c 'name=$$0; cfg=$$1; seed=$$2; shift 2; \
	    case " $(TOP_CONFIGS) " in *" $$cfg "*) ;; *) exit 0;; esac; \
	    if [ $$cfg = small ]; then \
	      log=$(TOP_SMALL_LOGS)/$$name.log; bin=$(COV_BIN); limit=$(TOP_TEST_TIMEOUT); \
	      set -- "$$@" +verilator+coverage+file+$(COV_BUILD)/data/$$name.dat; \
	    else \
	      log=$(TOP_FULL_LOGS)/$$name.log; bin=$(TOP_BUILD)/tb_$$cfg/Vrvm_tb_top; limit=$(TOP_FULL_TEST_TIMEOUT); \
	    fi; \
	    rm -f $$log.rc; start=$$(date +%s); \
	    timeout $$limit $$bin +test=$$name +seed=$$seed \
	      +verilator+seed+$$seed +verilator+rand+reset+2 "$$@" > $$log 2>&1; \
	    echo $$? > $$log.rc; echo $$(( $$(date +%s) - start )) > $$log.time; times > $$log.cpu'
	@case " $(TOP_CONFIGS) " in *" small "*) \
	  grep -v '^\s*#' $(TOP_TEST_LIST) | awk '$$2 == "small" { print $$1 }' | \
	    while read name; do echo "$$(cat $(TOP_SMALL_LOGS)/$$name.log.time 2>/dev/null || echo 100000) $$name"; done \
	    > $(COV_BUILD)/durations.txt; \
	  touch $(COV_BUILD)/small.stamp;; esac
	@$(MAKE) --no-print-directory top-times
	@pass=0; fail=0; skip=0; status=0; \
	while read name cfg seed rest; do \
	  case "$$name" in ''|'#'*) continue;; esac; \
	  case " $(TOP_CONFIGS) " in *" $$cfg "*) ;; *) skip=$$((skip+1)); echo "NOT RUN $$name ($$cfg)"; continue;; esac; \
	  if [ $$cfg = small ]; then log=$(TOP_SMALL_LOGS)/$$name.log; else log=$(TOP_FULL_LOGS)/$$name.log; fi; \
	  rc=$$(cat $$log.rc 2>/dev/null || echo missing); \
	  grep -E '^(release latency|L2-hit throughput|streaming reads|load wait):' $$log 2>/dev/null | sed "s/^/  $$name ($$cfg): /"; \
	  if [ "$$rc" = 0 ] && grep -q "^test-top: $$name PASS" $$log; then \
	    pass=$$((pass+1)); echo "PASS $$name ($$cfg, seed $$seed)"; \
	  else \
	    fail=$$((fail+1)); \
	    known=$$(awk -v n=$$name -v c=$$cfg '$$1 == n && ($$2 == c || ($$2 != "small" && $$2 != "full")) \
	      { $$1 = ""; if ($$2 == c) $$2 = ""; sub(/^ +/, ""); print; exit }' $(TOP_KNOWN_FAILURES) 2>/dev/null); \
	    if [ -n "$$known" ]; then \
	      echo "KNOWN FAIL $$name ($$cfg, seed $$seed, exit $$rc): $$known"; \
	    else \
	      echo "FAIL $$name ($$cfg, seed $$seed, exit $$rc), log $$log"; status=1; \
	    fi; \
	  fi; \
	done < $(TOP_TEST_LIST); \
	echo "test-top: $$pass passed, $$fail failed, $$skip not run"; \
	exit $$status

# wall and cpu seconds of every run of the last test-top, and the cpu of each configuration
TOP_TIMES = $(TOP_BUILD)/top-times.txt

top-times:
	@mkdir -p $(TOP_BUILD); : > $(TOP_TIMES)
	@while read name cfg seed rest; do \
	  case "$$name" in ''|'#'*) continue;; esac; \
	  case " $(TOP_CONFIGS) " in *" $$cfg "*) ;; *) continue;; esac; \
	  if [ $$cfg = small ]; then log=$(TOP_SMALL_LOGS)/$$name.log; else log=$(TOP_FULL_LOGS)/$$name.log; fi; \
	  [ -f $$log.cpu ] || continue; \
	  echo "$$name $$cfg $$(cat $$log.time) $$(tail -n 1 $$log.cpu)"; \
	done < $(TOP_TEST_LIST) | \
	awk -v out=$(TOP_TIMES) '{ cpu = 0; for (i = 4; i <= 5; i++) { split($$i, part, "m"); cpu += part[1] * 60 + part[2] } \
	    printf "%s %s %d s wall %.0f s cpu\n", $$1, $$2, $$3, cpu > out; total[$$2] += cpu; runs[$$2]++ } \
	  END { for (cfg in total) printf "top-times: %d %s runs, %.1f cpu-minutes\n", runs[cfg], cfg, total[cfg] / 60 }'
	@sort -k6,6nr $(TOP_TIMES) | head -n 12

# the throughput measurements alone, on the full model
perf-top:
	@$(MAKE) --no-print-directory run-top TEST=perf_l2_hit CFG=full; a=$$?; \
	$(MAKE) --no-print-directory run-top TEST=perf_stream CFG=full; b=$$?; \
	test $$a = 0 && test $$b = 0

# Negative tests of the port assertions of rvm_mss. Every line of the first list breaks one rule
# on one input port of the two-SM model, and every line of the second runs a copy of the RTL in
# which the unit that drives an output breaks one rule there. A line passes only if the run stops
# on that rule's own assertion, or for the message "none" only if the run passes. PORT_FAULT_BIN
# may name another two-SM model with assertions, such as COV_BIN.
PORT_FAULT_LIST := dv/tests/cases/port_faults.txt
PORT_FAULT_BIN ?= $(TOP_SMALL_BIN)
PLANTED_LIST := dv/tests/cases/port_faults_planted.txt
PLANTED_DIR := $(TOP_BUILD)/port_faults/planted
PLANTED_BIN := $(PLANTED_DIR)/obj/Vrvm_tb_top

# The copy is built without coverage or optimization, since its runs stop within a few hundred
# cycles and the build is most of the target's time. Its planted code adds variables to the
# model's class header, so it takes no objects of another model from ccache.
PLANTED_CFLAGS ?= -O0

$(PLANTED_BIN): $(TOP_RTL_SRC) $(TOP_TB_DEPS) dv/tests/port_faults.py $(wildcard dv/tests/port_faults/*.svh)
	@rm -rf $(PLANTED_DIR)
	@mkdir -p $(PLANTED_DIR)/src $(PLANTED_DIR)/obj
	@cp --parents $(TOP_RTL_SRC) $(TOP_TB_DEPS) $(PLANTED_DIR)/src/
	@python3 dv/tests/port_faults.py --plant $(PLANTED_DIR)/src
	@echo "building $@"
	@cd $(PLANTED_DIR)/src && $(TOP_VERILATOR) $(TOP_VFLAGS) \
	  -MAKEFLAGS OPT_FAST=$(PLANTED_CFLAGS) -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=$(PLANTED_CFLAGS) \
	  --Mdir $(abspath $(PLANTED_DIR))/obj -o Vrvm_tb_top $(TOP_RTL_SRC) $(TOP_TB_SRC) \
	  > $(abspath $(PLANTED_DIR))/build.log 2>&1 \
	  || (tail -n 40 $(abspath $(PLANTED_DIR))/build.log; exit 1)

.PHONY: test-port-assertions check-port-assertions build-planted

build-planted: $(PLANTED_BIN)

test-port-assertions: $(PORT_FAULT_BIN) $(PLANTED_BIN)
	@python3 dv/tests/port_faults.py --list $(PORT_FAULT_LIST) --binary $(PORT_FAULT_BIN) \
	  --planted-list $(PLANTED_LIST) --planted-binary $(PLANTED_BIN) \
	  --logs $(TOP_BUILD)/port_faults --jobs $(TOP_JOBS)

# Every fault, the input faults on the coverage model that test-top has built and the planted
# ones on their own copy, for make check.
check-port-assertions:
	@$(MAKE) --no-print-directory test-port-assertions PORT_FAULT_BIN=$(COV_BIN)
