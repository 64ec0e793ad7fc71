rtl/rvm_pkg.sv
rtl/rvm_l1_pipe_pkg.sv
rtl/rvm_l2_atomic_fp_pkg.sv
rtl/rvm_l2_pkg.sv
rtl/rvm_sram_pkg.sv
rtl/rvm_coalescer_pkg.sv
rtl/rvm_age_arb.sv
rtl/rvm_coalescer.sv
rtl/rvm_coalescer_bytes.sv
rtl/rvm_coalescer_ctrl.sv
rtl/rvm_csr.sv
rtl/rvm_csr_counters.sv
rtl/rvm_err_log.sv
rtl/rvm_fifo.sv
rtl/rvm_l1.sv
rtl/rvm_l1_access.sv
rtl/rvm_l1_banks.sv
rtl/rvm_l1_decide.sv
rtl/rvm_l1_hold.sv
rtl/rvm_l1_mshr.sv
rtl/rvm_l1_pipe.sv
rtl/rvm_l1_ports.sv
rtl/rvm_l1_queue.sv
rtl/rvm_l1_rsp.sv
rtl/rvm_l1_scope.sv
rtl/rvm_l1_sender.sv
rtl/rvm_l1_shared.sv
rtl/rvm_l1_admit.sv
rtl/rvm_l1_bank_stage.sv
rtl/rvm_l1_pass_stage.sv
rtl/rvm_l1_shared_ctrl.sv
rtl/rvm_l1_shared_lanes.sv
rtl/rvm_l1_shared_plan.sv
rtl/rvm_l1_tags.sv
rtl/rvm_l2_amo_path.sv
rtl/rvm_l2_atomic.sv
rtl/rvm_l2_atomic_fadd.sv
rtl/rvm_l2_data.sv
rtl/rvm_l2_decide.sv
rtl/rvm_l2_decide_install.sv
rtl/rvm_l2_decide_lock.sv
rtl/rvm_l2_decide_request.sv
rtl/rvm_l2_decide_scrub.sv
rtl/rvm_l2_decide_sweep.sv
rtl/rvm_l2_drain.sv
rtl/rvm_l2_ecc.sv
rtl/rvm_l2_errq.sv
rtl/rvm_l2_events.sv
rtl/rvm_l2_issue.sv
rtl/rvm_l2_lock.sv
rtl/rvm_l2_line_buffer.sv
rtl/rvm_l2_mshr.sv
rtl/rvm_l2_mshr_fill.sv
rtl/rvm_l2_mshr_table.sv
rtl/rvm_l2_mshr_written.sv
rtl/rvm_l2_replay.sv
rtl/rvm_l2_result.sv
rtl/rvm_l2_rsp.sv
rtl/rvm_l2_slice.sv
rtl/rvm_l2_sweep.sv
rtl/rvm_l2_scrub.sv
rtl/rvm_l2_tag.sv
rtl/rvm_l2_update.sv
rtl/rvm_l2_wbuf.sv
rtl/rvm_maint.sv
rtl/rvm_mem_port.sv
rtl/rvm_mss.sv
rtl/rvm_mss_status.sv
rtl/rvm_reset_sync.sv
rtl/rvm_secded_dec.sv
rtl/rvm_secded_enc.sv
rtl/rvm_sram_fault.sv
rtl/rvm_sram_1p.sv
rtl/rvm_sram_1p_array.sv
rtl/rvm_sram_1r1w.sv
rtl/rvm_sram_1r1w_array.sv
rtl/asap7/fakeram7_256x256.sv
rtl/asap7/fakeram7_256x34.sv
rtl/asap7/fakeram7_256x32.sv
rtl/asap7/fakeregfile_128x64.sv
rtl/asap7/fakeregfile_64x64.sv
rtl/asap7/fakeregfile_32x46.sv
rtl/rvm_xbar.sv
rtl/rvm_xbar_alloc.sv
rtl/rvm_xbar_net.sv
rtl/rvm_xbar_voq.sv
