PNR_BUILD  := $(abspath $(BUILD))/pnr
# every block of syn/pnr/blocks.txt, the top-level units first, then the small ones
PNR_ALL    := rvm_err_log_block rvm_reset_sync_block rvm_maint_block rvm_csr_block \
              rvm_mem_port_block rvm_l2_errq_block rvm_l2_scrub_block rvm_l2_replay_block \
              rvm_l2_sweep_block rvm_l1_scope_block rvm_l2_lock_block rvm_l2_issue_block \
              rvm_l2_decide_block \
              rvm_l2_tag_block rvm_l2_data_block rvm_l1_rsp_block rvm_l1_sender_block \
              rvm_l2_rsp_block rvm_coalescer_ctrl_block rvm_coalescer_bytes_block \
              rvm_l2_atomic_block rvm_l2_amo_path_block \
              rvm_xbar_block rvm_l2_wbuf_block rvm_l2_line_buffer_block rvm_l1_mshr_block \
              rvm_l1_hold_block rvm_l1_tags_block rvm_l1_shared_ctrl_block rvm_l1_shared_plan_block \
              rvm_l1_shared_lanes_block rvm_l1_decide_block \
              rvm_l1_access_block
# the units of the L2 MSHR unit and of the L1 pipeline
PNR_ALL    += rvm_l2_mshr_table_block rvm_l2_mshr_written_block rvm_l2_mshr_fill_block \
              rvm_l1_admit_block rvm_l1_pass_stage_block rvm_l1_bank_stage_block \
              rvm_l1_ports_block rvm_mss_status_block
# the slice's own stages
PNR_ALL    += rvm_l2_update_block rvm_l2_result_block rvm_l2_events_block rvm_l2_drain_block
PNR_BLOCKS ?= $(PNR_ALL)
PNR_CORES  ?= 4

# The flow is a make of its own, so none of this make's flags or variables reach it.
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
           DESIGN_CONFIG=$(abspath syn/pnr/config.mk) WORK_HOME=$(PNR_BUILD) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-layout

# blocks one after another, every one tried, then one summary that fails on any violation
pnr: pnr-layout
	python3 syn/pnr/check.py $(PNR_BUILD) $(PNR_BLOCKS)

pnr-layout:
	@python3 syn/pnr/block.py cover $(PNR_ALL)
	@mkdir -p $(PNR_BUILD)
	@for block in $(PNR_BLOCKS); do \
	  echo "pnr: $$block"; \
	  rm -f $(PNR_BUILD)/reports/asap7/$$block/base/6_block.rpt; \
	  python3 syn/pnr/block.py wrapper $$block $(PNR_BUILD)/wrappers/$$block.sv && \
	  $(PNR_FLOW) PNR_BLOCK=$$block > $(PNR_BUILD)/$$block.log 2>&1 && \
	  $(PNR_FLOW) PNR_BLOCK=$$block RUN_SCRIPT=$(abspath syn/pnr/report.tcl) \
	    RUN_LOG_NAME_STEM=6_block run >> $(PNR_BUILD)/$$block.log 2>&1 || \
	    echo "pnr: $$block stopped, see $(PNR_BUILD)/$$block.log"; \
	done
