MODEL_SRC_DIR := dv/model
MODEL_OUT_DIR := build/model
MODEL_TIME_LIMIT := 300
MODEL_CFLAGS := -O2 -mcx16
# the search and liveness links of each state are kept unpacked, which costs
# memory and saves about a third of the slice model's time
MODEL_RUMUR_FLAGS := --deadlock-detection stuck --threads $(JOBS) --pack-state off

# faulty copies of the slice model fail in tens of thousands of states, and
# their traces would fill hundreds of megabytes, so only the messages are kept
MODEL_FAULT_FLAGS_rvm_l2_pipe := --counterexample-trace off

MODEL_NAMES := rvm_scope_msg rvm_l1_pipe rvm_l2_pipe

# faulty variants, each sets one protocol constant to 0 and must fail
MODEL_FAULTS := \
  rvm_scope_msg.ACQ_WAITS_READS \
  rvm_scope_msg.REL_WAITS_READS \
  rvm_scope_msg.SYS_CLEAR_AFTER_ACKS \
  rvm_scope_msg.SWEEP_CLOSES_MSHRS \
  rvm_l1_pipe.STORE_CLOSES_MSHR \
  rvm_l1_pipe.EPOCH_CHECK \
  rvm_l1_pipe.FORWARD_H \
  rvm_l1_pipe.FORWARD_C \
  rvm_l1_pipe.COUNT_AT_EMIT \
  rvm_l2_pipe.WBUF_CMD_FORWARD \
  rvm_l2_pipe.LOCK_IN_ORDER \
  rvm_l2_pipe.MERGE_IN_ORDER \
  rvm_l2_pipe.DED_WRITES_NOTHING \
  rvm_l2_pipe.KEEP_CORRECTION_LOCK \
  rvm_l2_pipe.CLEAN_WRITES_NOTHING \
  rvm_l2_pipe.VOID_KEEPS_HEAD \
  rvm_l2_pipe.WBUF_AWAITS_LINE \
  rvm_l2_pipe.AMO_ERROR_WRITES_NOTHING \
  rvm_l2_pipe.FILL_FAIL_ANSWERS_AMO

MODEL_PASS := $(addprefix $(MODEL_OUT_DIR)/,$(addsuffix .pass,$(MODEL_NAMES)))
MODEL_FAIL := $(addprefix $(MODEL_OUT_DIR)/,$(addsuffix .fault,$(MODEL_FAULTS)))

.PHONY: model model-tool

model: $(MODEL_PASS) $(MODEL_FAIL)
	@for f in $(MODEL_PASS) $(MODEL_FAIL); do cat $$f; done

model-tool:
	@command -v rumur >/dev/null || (apt-get update && apt-get install -y rumur)

# a model passes only when the verifier ends with no error and no deadlock,
# and every cover property was reached
$(MODEL_OUT_DIR)/%.pass: $(MODEL_SRC_DIR)/%.m | model-tool
	@mkdir -p $(MODEL_OUT_DIR)
	rumur $(MODEL_RUMUR_FLAGS) --output $(MODEL_OUT_DIR)/$*.c $<
	cc $(MODEL_CFLAGS) -o $(MODEL_OUT_DIR)/$* $(MODEL_OUT_DIR)/$*.c -lpthread
	@rc=0; timeout $(MODEL_TIME_LIMIT) $(MODEL_OUT_DIR)/$* > $(MODEL_OUT_DIR)/$*.log 2>&1 || rc=$$?; \
	  states=$$(grep -E '^[[:space:]]*[0-9]+ states' $(MODEL_OUT_DIR)/$*.log | tail -1 | sed 's/^[[:space:]]*//'); \
	  if [ $$rc -eq 0 ] && grep -q 'No error found' $(MODEL_OUT_DIR)/$*.log \
	    && ! grep -q 'hit 0 times' $(MODEL_OUT_DIR)/$*.log; then \
	    echo "PASS $*: $$states" > $@; \
	  else \
	    echo "FAIL $* (exit $$rc, see $(MODEL_OUT_DIR)/$*.log)"; exit 1; \
	  fi

# a faulty variant passes this check only when its verifier reports an error,
# and it keeps exploring so that every property the fault breaks is listed
$(MODEL_OUT_DIR)/%.fault: $(MODEL_SRC_DIR)/rvm_scope_msg.m $(MODEL_SRC_DIR)/rvm_l1_pipe.m \
    $(MODEL_SRC_DIR)/rvm_l2_pipe.m | model-tool
	@mkdir -p $(MODEL_OUT_DIR)
	@model=$(basename $*); const=$(subst .,,$(suffix $*)); \
	  grep -q "^  $$const: 1;" $(MODEL_SRC_DIR)/$$model.m || { echo "FAIL $*: constant not found"; exit 1; }; \
	  sed "s/^  $$const: 1;/  $$const: 0;/" $(MODEL_SRC_DIR)/$$model.m > $(MODEL_OUT_DIR)/$*.m
	rumur $(MODEL_RUMUR_FLAGS) $(MODEL_FAULT_FLAGS_$(basename $*)) --max-errors 100000 \
	  --output $(MODEL_OUT_DIR)/$*.c $(MODEL_OUT_DIR)/$*.m
	cc $(MODEL_CFLAGS) -o $(MODEL_OUT_DIR)/$* $(MODEL_OUT_DIR)/$*.c -lpthread
	@rc=0; timeout $(MODEL_TIME_LIMIT) $(MODEL_OUT_DIR)/$* > $(MODEL_OUT_DIR)/$*.log 2>&1 || rc=$$?; \
	  errors=$$(grep -E '^[[:space:]]*[0-9]+ error\(s\) found' $(MODEL_OUT_DIR)/$*.log | grep -oE '[0-9]+' | head -1); \
	  what=$$({ grep -A2 'error trace for the error' $(MODEL_OUT_DIR)/$*.log | grep -vE 'error trace|^--|^[[:space:]]*$$'; \
	    grep -E '^[[:space:]]*liveness property .* violated' $(MODEL_OUT_DIR)/$*.log; } \
	    | sed 's/^[[:space:]]*//' | sort | uniq -c | sed 's/^ *//' | paste -sd';' -); \
	  if [ $$rc -ne 124 ] && [ -n "$$errors" ] && [ "$$errors" -gt 0 ]; then \
	    echo "CAUGHT $*: $$errors error states ($$what)" > $@; \
	  else \
	    echo "FAIL $*: faulty variant not caught (exit $$rc)"; exit 1; \
	  fi
