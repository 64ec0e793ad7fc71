FORMAL_BUILD := build/formal
FORMAL_JOBS ?= $(JOBS)

# one proof a line: sby file under dv/formal and its task, longest first
FORMAL_PROOFS ?= \
	rvm_mem_port:write_burst \
	rvm_mem_port:write_id \
	rvm_xbar_net:rsp_2x4_d2_bound \
	rvm_mem_port:read_route \
	rvm_mem_port:read_budget \
	rvm_mem_port:write_response \
	rvm_mem_port:write_data \
	rvm_xbar_net:rsp_2x4_d2_credit \
	rvm_xbar_net:rsp_2x4_d2_order \
	rvm_xbar_net:req_2x2_d2_order \
	rvm_xbar_net:req_2x2_d2_credit \
	rvm_mem_port:read_id \
	rvm_fifo:depth4 \
	rvm_maint:sequence \
	rvm_fifo:depth3 \
	rvm_age_arb:n4 \
	rvm_age_arb:n3 \
	rvm_l1_tags:sets4 \
	rvm_l1_queue:staged4 \
	rvm_l1_queue:staged3 \
	rvm_l1_queue:direct4 \
	rvm_l2_amo_path:early_set

FORMAL_SVA_RTL := rtl/rvm_pkg.sv rtl/rvm_fifo.sv rtl/rvm_age_arb.sv rtl/rvm_sram_pkg.sv rtl/rvm_sram_fault.sv rtl/rvm_sram_1r1w.sv \
	rtl/rvm_xbar_voq.sv rtl/rvm_xbar_alloc.sv rtl/rvm_xbar_net.sv rtl/rvm_mem_port.sv rtl/rvm_maint.sv \
	rtl/rvm_l1_tags.sv
FORMAL_SVA_TB := dv/formal/rvm_fifo_formal.sv dv/formal/rvm_age_arb_formal.sv \
	dv/formal/rvm_xbar_net_formal.sv dv/formal/rvm_mem_port_formal.sv dv/formal/rvm_maint_formal.sv \
	dv/formal/rvm_l1_tags_formal.sv \
	dv/formal/rvm_formal_tb.sv
FORMAL_SVA_SEEDS ?= 1 2 3

# waivers: SYNCASYNCNET because assertions sample rst_n in disable iff, UNUSEDPARAM for package
# constants and the proof group parameter, UNUSEDSIGNAL for payload bits the checks ignore and
# the one-expression forms used only by the proofs, CMPCONST because the fifo's own bound check
# is constant at depth 3
FORMAL_SVA_VFLAGS := --binary --timing --assert -Wall -Wno-SYNCASYNCNET -Wno-UNUSEDPARAM \
	-Wno-UNUSEDSIGNAL -Wno-CMPCONST \
	--x-assign unique --x-initial unique --top-module rvm_formal_tb -CFLAGS -O1 -j $(FORMAL_JOBS)

# equivalence proofs of split units: eqy file under dv/formal, run from the repository root
FORMAL_EQUIV ?= rvm_l2_mshr_split rvm_l2_mshr_split4

.PHONY: formal formal-sva formal-equiv

# Each proof runs in its own sby directory and leaves one result line with its wall and cpu
# time. A timeout, an error or any status other than PASS counts as failed.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/*.result
	@echo $(FORMAL_PROOFS) | tr ' ' '\n' | xargs -P $(FORMAL_JOBS) -I{} sh -c '\
	  unit=$${1%%:*}; task=$${1#*:}; dir=$(FORMAL_BUILD)/$${unit}_$$task; \
	  start=$$(date +%s); \
	  TMPDIR=/tmp sby -f -d $$dir dv/formal/$$unit.sby $$task > $$dir.log 2>&1; \
	  end=$$(date +%s); \
	  status=$$(cut -d" " -f1 $$dir/status 2>/dev/null); \
	  mode=$$(sed -n "s/^mode *//p" $$dir/config.sby 2>/dev/null | head -n 1); \
	  depth=$$(sed -n "s/^depth *//p" $$dir/config.sby 2>/dev/null | head -n 1); \
	  if [ "$$mode" = prove ]; then reach=unbounded; else reach="bounded, depth $${depth:-20}"; fi; \
	  cpu=$$(sed -n "s/.*Elapsed process time.*(\([0-9]*\)).*/\1/p" $$dir/logfile.txt 2>/dev/null | tail -n 1); \
	  echo "$${status:-ERROR} $$unit $$task ($$reach) $$((end - start)) s, $${cpu:-?} s cpu" > $(FORMAL_BUILD)/$${unit}_$$task.result' \
	  sh {}
	@pass=0; fail=0; \
	for proof in $(FORMAL_PROOFS); do \
	  unit=$${proof%%:*}; task=$${proof#*:}; result=$(FORMAL_BUILD)/$${unit}_$$task.result; \
	  line=$$(cat $$result 2>/dev/null || echo "ERROR $$unit $$task (no result)"); \
	  echo "$$line"; \
	  case "$$line" in PASS*) pass=$$((pass + 1));; *) fail=$$((fail + 1));; esac; \
	done; \
	echo "formal: $$pass passed, $$fail failed"; \
	test $$fail = 0

$(FORMAL_BUILD)/sva/Vrvm_formal_tb: $(FORMAL_SVA_RTL) $(FORMAL_SVA_TB) dv/formal/formal.mk
	@mkdir -p $(FORMAL_BUILD)/sva
	verilator $(FORMAL_SVA_VFLAGS) --Mdir $(FORMAL_BUILD)/sva/obj -o ../Vrvm_formal_tb \
	  $(FORMAL_SVA_RTL) $(FORMAL_SVA_TB)

formal-sva: $(FORMAL_BUILD)/sva/Vrvm_formal_tb
	@for seed in $(FORMAL_SVA_SEEDS); do \
	  echo "formal-sva: seed $$seed"; \
	  $(FORMAL_BUILD)/sva/Vrvm_formal_tb +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	    || exit 1; \
	done

# Each eqy run leaves one result line with its wall time and its partition counts. Anything but
# DONE (PASS) with no failed partition counts as failed.
formal-equiv:
	@mkdir -p $(FORMAL_BUILD)
	@pass=0; fail=0; \
	for proof in $(FORMAL_EQUIV); do \
	  dir=$(FORMAL_BUILD)/$$proof; start=$$(date +%s); \
	  TMPDIR=/tmp eqy -f -d $$dir -j $(FORMAL_JOBS) dv/formal/$$proof.eqy > $$dir.log 2>&1; \
	  end=$$(date +%s); \
	  proved=$$(grep -c "Successfully proved equivalence of partition" $$dir.log); \
	  failed=$$(grep -c "Failed to prove equivalence of partition" $$dir.log); \
	  if grep -q "DONE (PASS" $$dir.log && [ $$failed = 0 ] && [ $$proved -gt 0 ]; then \
	    status=PASS; pass=$$((pass + 1)); else status=FAIL; fail=$$((fail + 1)); fi; \
	  echo "$$status $$proof ($$proved partitions proved, $$failed failed) $$((end - start)) s"; \
	done; \
	echo "formal-equiv: $$pass passed, $$fail failed"; \
	test $$fail = 0
