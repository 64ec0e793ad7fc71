module rvm_cover_mss
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input logic        [CFG.num_sms-1:0] sm_req_valid,
    input logic        [CFG.num_sms-1:0] sm_req_ready,
    input rvm_sm_req_t                   sm_req       [CFG.num_sms],
    input logic        [CFG.num_sms-1:0] sm_rsp_valid,
    input logic        [CFG.num_sms-1:0] sm_rsp_ready,
    input rvm_sm_rsp_t                   sm_rsp       [CFG.num_sms],

    input logic        [CFG.num_ports-1:0] axi_aw_valid,
    input logic        [CFG.num_ports-1:0] axi_aw_ready,
    input logic        [CFG.num_ports-1:0] axi_w_valid,
    input logic        [CFG.num_ports-1:0] axi_w_ready,
    input rvm_axi_w_t                      axi_w        [CFG.num_ports],
    input logic        [CFG.num_ports-1:0] axi_b_valid,
    input logic        [CFG.num_ports-1:0] axi_b_ready,
    input rvm_axi_b_t                      axi_b        [CFG.num_ports],
    input logic        [CFG.num_ports-1:0] axi_ar_valid,
    input logic        [CFG.num_ports-1:0] axi_ar_ready,
    input logic        [CFG.num_ports-1:0] axi_r_valid,
    input logic        [CFG.num_ports-1:0] axi_r_ready,
    input rvm_axi_r_t                      axi_r        [CFG.num_ports],

    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic apb_pready,
    input logic apb_pslverr,
    input logic irq
);

  localparam int unsigned NumSms = CFG.num_sms;
  localparam int unsigned NumPorts = CFG.num_ports;
  localparam int unsigned NumAmo = 11;

  // accepted requests by kind
  logic [NumSms-1:0] take;
  logic [NumSms-1:0] take_load;
  logic [NumSms-1:0] take_store;
  logic [NumSms-1:0] take_atomic;
  logic [NumSms-1:0] take_fence;
  logic [NumSms-1:0] take_shared_load;
  logic [NumSms-1:0] take_shared_store;
  logic [NumSms-1:0] take_stream_load;
  logic [NumSms-1:0] take_uncached_load;
  logic [NumSms-1:0] take_sys_store;
  logic [NumAmo-1:0] take_amo;

  always_comb begin
    take_amo = '0;
    for (int sm = 0; sm < NumSms; sm++) begin
      take[sm] = sm_req_valid[sm] && sm_req_ready[sm];
      take_load[sm] = take[sm] && sm_req[sm].op == RVM_OP_LOAD;
      take_store[sm] = take[sm] && sm_req[sm].op == RVM_OP_STORE;
      take_atomic[sm] = take[sm] && sm_req[sm].op == RVM_OP_ATOMIC;
      take_fence[sm] = take[sm] && sm_req[sm].op == RVM_OP_FENCE;
      take_shared_load[sm] = take_load[sm] && sm_req[sm].space == RVM_SPACE_SHARED;
      take_shared_store[sm] = take_store[sm] && sm_req[sm].space == RVM_SPACE_SHARED;
      take_stream_load[sm] = take_load[sm] && sm_req[sm].space == RVM_SPACE_GLOBAL
          && sm_req[sm].policy == RVM_POL_STREAM;
      take_uncached_load[sm] = take_load[sm] && sm_req[sm].space == RVM_SPACE_GLOBAL
          && sm_req[sm].policy == RVM_POL_UNCACHED;
      take_sys_store[sm] = take_store[sm] && sm_req[sm].space == RVM_SPACE_GLOBAL
          && sm_req[sm].sys_shared;
      for (int op = 0; op < NumAmo; op++) begin
        if (take_atomic[sm] && sm_req[sm].space == RVM_SPACE_GLOBAL && int'(sm_req[sm].amo) == op) begin
          take_amo[op] = 1'b1;
        end
      end
    end
  end

  // response codes, on the request status, on any lane or as a fence write error
  logic [NumSms-1:0] give;
  logic [2**$bits(rvm_err_e)-1:0] give_code;

  always_comb begin
    give_code = '0;
    for (int sm = 0; sm < NumSms; sm++) begin
      give[sm] = sm_rsp_valid[sm] && sm_rsp_ready[sm];
      if (give[sm] && sm_rsp[sm].beat_valid) begin
        give_code[sm_rsp[sm].status] = 1'b1;
        for (int lane = 0; lane < RVM_LANES; lane++) begin
          if (sm_rsp[sm].lane_mask[lane]) give_code[sm_rsp[sm].lane_err[lane]] = 1'b1;
        end
      end
      if (give[sm] && sm_rsp[sm].fence_error != '0) give_code[RVM_ERR_WRITE] = 1'b1;
    end
  end

  // axi events
  logic ar_stall;
  logic aw_stall;
  logic w_stall;
  logic w_poison;
  logic r_slverr;
  logic r_decerr;
  logic r_poison;
  logic b_error;

  always_comb begin
    ar_stall = 1'b0;
    aw_stall = 1'b0;
    w_stall  = 1'b0;
    w_poison = 1'b0;
    r_slverr = 1'b0;
    r_decerr = 1'b0;
    r_poison = 1'b0;
    b_error  = 1'b0;
    for (int port = 0; port < NumPorts; port++) begin
      if (axi_ar_valid[port] && !axi_ar_ready[port]) ar_stall = 1'b1;
      if (axi_aw_valid[port] && !axi_aw_ready[port]) aw_stall = 1'b1;
      if (axi_w_valid[port] && !axi_w_ready[port]) w_stall = 1'b1;
      if (axi_w_valid[port] && axi_w_ready[port] && axi_w[port].user) w_poison = 1'b1;
      if (axi_r_valid[port] && axi_r_ready[port]) begin
        if (axi_r[port].resp == RVM_AXI_SLVERR) r_slverr = 1'b1;
        if (axi_r[port].resp == RVM_AXI_DECERR) r_decerr = 1'b1;
        if (axi_r[port].user) r_poison = 1'b1;
      end
      if (axi_b_valid[port] && axi_b_ready[port] && axi_b[port].resp != RVM_AXI_OKAY) b_error = 1'b1;
    end
  end

  // requests still unanswered, for reset under traffic
  int   outstanding;
  logic rst_n_last;

  always_ff @(posedge clk) begin
    rst_n_last <= rst_n;
    if (!rst_n) outstanding <= 0;
    else outstanding <= outstanding + $countones(take) - $countones(give & last_beat());
  end

  function automatic logic [NumSms-1:0] last_beat();
    for (int sm = 0; sm < NumSms; sm++) last_beat[sm] = sm_rsp[sm].last;
  endfunction

  // sm ports
  cov_load: cover property (@(posedge clk) disable iff (!rst_n) |take_load);
  cov_store: cover property (@(posedge clk) disable iff (!rst_n) |take_store);
  cov_atomic: cover property (@(posedge clk) disable iff (!rst_n) |take_atomic);
  cov_fence: cover property (@(posedge clk) disable iff (!rst_n) |take_fence);
  cov_shared_load: cover property (@(posedge clk) disable iff (!rst_n) |take_shared_load);
  cov_shared_store: cover property (@(posedge clk) disable iff (!rst_n) |take_shared_store);
  cov_stream_load: cover property (@(posedge clk) disable iff (!rst_n) |take_stream_load);
  cov_uncached_load: cover property (@(posedge clk) disable iff (!rst_n) |take_uncached_load);
  cov_sys_shared_store: cover property (@(posedge clk) disable iff (!rst_n) |take_sys_store);
  cov_two_sms_same_cycle: cover property (@(posedge clk) disable iff (!rst_n) $countones(take) > 1);
  cov_req_stall: cover property (@(posedge clk) disable iff (!rst_n) |(sm_req_valid & ~sm_req_ready));
  cov_rsp_stall: cover property (@(posedge clk) disable iff (!rst_n) |(sm_rsp_valid & ~sm_rsp_ready));
  cov_rsp_multi_beat: cover property (@(posedge clk) disable iff (!rst_n) |(give & ~last_beat()));

  // atomic operations
  cov_amo_add: cover property (@(posedge clk) disable iff (!rst_n) take_amo[RVM_AMO_ADD]);
  cov_amo_smin: cover property (@(posedge clk) disable iff (!rst_n) take_amo[RVM_AMO_SMIN]);
  cov_amo_smax: cover property (@(posedge clk) disable iff (!rst_n) take_amo[RVM_AMO_SMAX]);
  cov_amo_umin: cover property (@(posedge clk) disable iff (!rst_n) take_amo[RVM_AMO_UMIN]);
  cov_amo_umax: cover property (@(posedge clk) disable iff (!rst_n) take_amo[RVM_AMO_UMAX]);
  cov_amo_and: cover property (@(posedge clk) disable iff (!rst_n) take_amo[RVM_AMO_AND]);
  cov_amo_or: cover property (@(posedge clk) disable iff (!rst_n) take_amo[RVM_AMO_OR]);
  cov_amo_xor: cover property (@(posedge clk) disable iff (!rst_n) take_amo[RVM_AMO_XOR]);
  cov_amo_exch: cover property (@(posedge clk) disable iff (!rst_n) take_amo[RVM_AMO_EXCH]);
  cov_amo_cas: cover property (@(posedge clk) disable iff (!rst_n) take_amo[RVM_AMO_CAS]);
  cov_amo_fadd: cover property (@(posedge clk) disable iff (!rst_n) take_amo[RVM_AMO_FADD]);

  // error codes returned to an sm
  cov_err_aperture: cover property (@(posedge clk) disable iff (!rst_n) give_code[RVM_ERR_APERTURE]);
  cov_err_misalign: cover property (@(posedge clk) disable iff (!rst_n) give_code[RVM_ERR_MISALIGN]);
  cov_err_atomic: cover property (@(posedge clk) disable iff (!rst_n) give_code[RVM_ERR_ATOMIC]);
  cov_err_shared: cover property (@(posedge clk) disable iff (!rst_n) give_code[RVM_ERR_SHARED]);
  cov_err_malformed: cover property (@(posedge clk) disable iff (!rst_n) give_code[RVM_ERR_MALFORMED]);
  cov_err_data: cover property (@(posedge clk) disable iff (!rst_n) give_code[RVM_ERR_DATA]);
  cov_err_write: cover property (@(posedge clk) disable iff (!rst_n) give_code[RVM_ERR_WRITE]);

  // axi4 master
  cov_axi_ar_stall: cover property (@(posedge clk) disable iff (!rst_n) ar_stall);
  cov_axi_aw_stall: cover property (@(posedge clk) disable iff (!rst_n) aw_stall);
  cov_axi_w_stall: cover property (@(posedge clk) disable iff (!rst_n) w_stall);
  cov_axi_w_poison: cover property (@(posedge clk) disable iff (!rst_n) w_poison);
  cov_axi_r_slverr: cover property (@(posedge clk) disable iff (!rst_n) r_slverr);
  cov_axi_r_decerr: cover property (@(posedge clk) disable iff (!rst_n) r_decerr);
  cov_axi_r_poison: cover property (@(posedge clk) disable iff (!rst_n) r_poison);
  cov_axi_b_error: cover property (@(posedge clk) disable iff (!rst_n) b_error);

  // apb4 and interrupt
  cov_apb_write: cover property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && apb_pready && apb_pwrite);
  cov_apb_read: cover property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && apb_pready && !apb_pwrite);
  cov_apb_slverr: cover property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && apb_pready && apb_pslverr);
  cov_irq: cover property (@(posedge clk) disable iff (!rst_n) irq);

  // reset points look at reset itself, so they have no disable iff
  cov_reset_under_traffic: cover property (@(posedge clk) !rst_n && outstanding != 0);
  cov_req_after_reset: cover property (@(posedge clk) rst_n && !rst_n_last && (|sm_req_valid));

endmodule

module rvm_cover_l1_mshr
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT,
    localparam int unsigned IndexW = $clog2(CFG.l1_mshrs),
    localparam int unsigned FreeW = $clog2(CFG.l1_mshrs + 1)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            invalidate,
    input logic                            alloc,
    input logic             [IndexW-1:0]   alloc_index,
    input logic             [ FreeW-1:0]   free_count,
    input logic                            open_valid,
    input logic                            open_full,
    input logic             [CFG.l1_mshrs-1:0] valid,
    input logic             [CFG.l1_mshrs-1:0] closed,
    input logic             [       1:0]   fill_valid,
    input logic             [IndexW-1:0]   fill_index [2],
    input logic             [       1:0]   fill_error
);

  // entries closed by an invalidation, as opposed to those allocated closed
  logic [CFG.l1_mshrs-1:0] invalidated;
  logic                    fill_invalidated;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      invalidated <= '0;
    end else begin
      invalidated <= invalidated | (invalidate ? valid & ~closed : '0);
      if (alloc) invalidated[alloc_index] <= 1'b0;
    end
  end

  always_comb begin
    fill_invalidated = 1'b0;
    for (int port = 0; port < 2; port++) begin
      if (fill_valid[port] && invalidated[fill_index[port]]) fill_invalidated = 1'b1;
    end
  end

  cov_l1_mshr_full: cover property (@(posedge clk) disable iff (!rst_n) free_count == '0);
  cov_l1_waiters_full: cover property (@(posedge clk) disable iff (!rst_n) open_valid && open_full);
  cov_l1_invalidate_miss_open: cover property (@(posedge clk) disable iff (!rst_n)
      invalidate && (valid & ~closed) != '0);
  cov_l1_fill_after_invalidate: cover property (@(posedge clk) disable iff (!rst_n) fill_invalidated);
  cov_l1_fill_error: cover property (@(posedge clk) disable iff (!rst_n) (fill_valid & fill_error) != '0);
  cov_l1_two_fills: cover property (@(posedge clk) disable iff (!rst_n) fill_valid == 2'b11);

endmodule

module rvm_cover_l1_scope
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic              [CFG.num_warps-1:0][2:0]       phase,
    input logic              [                  2:0]        phase_release,
    input logic              [                  2:0]        phase_acquire,
    input logic              [                  2:0]        phase_system,
    input logic              [CFG.num_warps-1:0]            reads_zero,
    input logic              [CFG.num_warps-1:0]            writes_zero,
    input rvm_scope_e        [CFG.num_warps-1:0]            fence_scope,
    input logic              [CFG.num_warps-1:0]            fence_taken,
    input logic              [CFG.num_warps-1:0]            fence_error,
    input logic                                             mode_request,
    input logic                                             mode_applied,
    input logic                                             mode_apply,
    input logic                                             l1_idle
);

  logic release_waits;
  logic acquire_waits;
  logic system_active;
  logic done_wg;
  logic done_dev;
  logic done_sys;
  logic done_write_error;

  always_comb begin
    release_waits = 1'b0;
    acquire_waits = 1'b0;
    system_active = 1'b0;
    done_wg = 1'b0;
    done_dev = 1'b0;
    done_sys = 1'b0;
    for (int w = 0; w < CFG.num_warps; w++) begin
      if (phase[w] == phase_release && !writes_zero[w]) release_waits = 1'b1;
      if (phase[w] == phase_acquire && !reads_zero[w]) acquire_waits = 1'b1;
      if (phase[w] == phase_system) system_active = 1'b1;
      if (fence_taken[w] && !fence_error[w] && fence_scope[w] == RVM_SCOPE_WG) done_wg = 1'b1;
      if (fence_taken[w] && !fence_error[w] && fence_scope[w] == RVM_SCOPE_DEV) done_dev = 1'b1;
      if (fence_taken[w] && !fence_error[w] && fence_scope[w] == RVM_SCOPE_SYS) done_sys = 1'b1;
    end
    done_write_error = (fence_taken & fence_error) != '0;
  end

  cov_release_waits_writes: cover property (@(posedge clk) disable iff (!rst_n) release_waits);
  cov_acquire_waits_load: cover property (@(posedge clk) disable iff (!rst_n) acquire_waits);
  cov_sys_acquire_active: cover property (@(posedge clk) disable iff (!rst_n) system_active);
  cov_fence_rsp_wg: cover property (@(posedge clk) disable iff (!rst_n) done_wg);
  cov_fence_rsp_dev: cover property (@(posedge clk) disable iff (!rst_n) done_dev);
  cov_fence_rsp_sys: cover property (@(posedge clk) disable iff (!rst_n) done_sys);
  cov_fence_rsp_write_error: cover property (@(posedge clk) disable iff (!rst_n) done_write_error);
  cov_fence_rsp_together: cover property (@(posedge clk) disable iff (!rst_n)
      !$onehot0(fence_taken));
  cov_carve_change_under_traffic: cover property (@(posedge clk) disable iff (!rst_n)
      mode_request && !mode_applied && !l1_idle);
  cov_carve_applied: cover property (@(posedge clk) disable iff (!rst_n) mode_apply);

endmodule

module rvm_cover_coalescer (
    input logic clk,
    input logic rst_n,
    input logic take_bad,
    input logic fence_valid,
    input logic lreq_valid,
    input logic lreq_ready
);

  cov_fence_malformed: cover property (@(posedge clk) disable iff (!rst_n) take_bad);
  cov_fence_passes_line: cover property (@(posedge clk) disable iff (!rst_n)
      fence_valid && lreq_valid && !lreq_ready);

endmodule

module rvm_cover_l1_sender #(
    parameter int unsigned CreditW = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic [CreditW-1:0] credits,
    input logic               head_valid
);

  cov_credit_exhausted: cover property (@(posedge clk) disable iff (!rst_n)
      credits == '0 && head_valid);

endmodule

module rvm_cover_l2_replay
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic [$clog2(CFG.l2_replay_depth+1)-1:0]     count
);

  cov_replay_not_empty: cover property (@(posedge clk) disable iff (!rst_n) count != '0);
  cov_replay_full: cover property (@(posedge clk) disable iff (!rst_n) 32'(count) == CFG.l2_replay_depth);

endmodule

module rvm_cover_l2_mshr
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       free_valid,
    input logic                                       match,
    input logic                                       match_waiters_full,
    input logic                                       cmd_valid,
    input logic                                       cmd_alloc,
    input logic            [RVM_L2_MSHR_W-1:0]        cmd_index,
    input logic                                       cmd_waiter_valid,
    input logic            [RVM_SM_W-1:0]             cmd_waiter_src,
    input logic                                       rd_rsp_valid,
    input rvm_mem_rd_rsp_t                            rd_rsp,
    input logic            [CFG.l2_mshrs-1:0]         closed,
    input logic            [CFG.l2_mshrs-1:0][RVM_LINE_BYTES-1:0] written
);

  localparam int unsigned Mshrs = CFG.l2_mshrs;
  localparam int unsigned Sources = 1 << RVM_SM_W;

  // sms waiting on each entry, kept here because the waiter list is in a ram
  logic [Mshrs-1:0][Sources-1:0] waiting_sms;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_sms <= '0;
    end else if (cmd_valid) begin
      if (cmd_alloc) waiting_sms[cmd_index] <= '0;
      if (cmd_waiter_valid) begin
        waiting_sms[cmd_index][cmd_waiter_src] <= 1'b1;
      end
    end
  end

  logic fill_failed;
  logic several_sms;
  logic sector_written;

  assign fill_failed = rd_rsp_valid && rd_rsp.error;
  assign several_sms = $countones(waiting_sms[rd_rsp.mshr]) > 1;
  assign sector_written = written[rd_rsp.mshr][RVM_SECTOR_BYTES*rd_rsp.sector+:RVM_SECTOR_BYTES] != '0;

  cov_l2_mshr_full: cover property (@(posedge clk) disable iff (!rst_n) !free_valid);
  cov_l2_waiters_full: cover property (@(posedge clk) disable iff (!rst_n) match && match_waiters_full);
  cov_fill_error_several_sms: cover property (@(posedge clk) disable iff (!rst_n)
      fill_failed && several_sms);
  cov_fill_decerr_several_sms: cover property (@(posedge clk) disable iff (!rst_n)
      fill_failed && rd_rsp.resp == RVM_AXI_DECERR && several_sms);
  cov_fill_error_partial_write: cover property (@(posedge clk) disable iff (!rst_n)
      fill_failed && sector_written);
  cov_fill_after_sys_acquire: cover property (@(posedge clk) disable iff (!rst_n)
      rd_rsp_valid && closed[rd_rsp.mshr]);

endmodule

module rvm_cover_l2_slice
  import rvm_pkg::*;
  import rvm_l2_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          t_valid,
    input rvm_req_kind_e t_kind,
    input logic          wb_match,
    input logic          mshr_match,
    input logic          mshr_free,
    input logic          do_replay,
    input logic          r_valid,
    input logic          data_read,
    input logic          evict,
    input logic          read_single,
    input logic          read_double,
    input logic          lock_rebuild
);

  // tag stage decisions
  cov_atomic_wbuf_hit: cover property (@(posedge clk) disable iff (!rst_n)
      t_valid && t_kind == RVM_REQ_ATOMIC && wb_match);
  cov_read_wbuf_hit: cover property (@(posedge clk) disable iff (!rst_n)
      t_valid && t_kind == RVM_REQ_READ && wb_match);
  cov_atomic_mshr_hit: cover property (@(posedge clk) disable iff (!rst_n)
      t_valid && t_kind == RVM_REQ_ATOMIC && mshr_match);
  cov_l2_miss_mshr_full: cover property (@(posedge clk) disable iff (!rst_n)
      t_valid && !mshr_match && !mshr_free);
  cov_l2_replay_pass: cover property (@(posedge clk) disable iff (!rst_n) t_valid && do_replay);

  // data read checks

  cov_ecc_single_corrected: cover property (@(posedge clk) disable iff (!rst_n)
      r_valid && data_read && read_single);
  cov_ecc_double_read: cover property (@(posedge clk) disable iff (!rst_n)
      r_valid && data_read && read_double);
  cov_ecc_double_dirty_victim: cover property (@(posedge clk) disable iff (!rst_n)
      r_valid && evict && read_double);

  // acknowledged write kept after a tag error dropped its entry
  cov_lock_rebuild: cover property (@(posedge clk) disable iff (!rst_n) lock_rebuild);

endmodule

module rvm_cover_l2_wbuf (
    input logic clk,
    input logic rst_n,
    input logic free_valid,
    input logic match
);

  cov_wbuf_full: cover property (@(posedge clk) disable iff (!rst_n) !free_valid);
  cov_wbuf_hit: cover property (@(posedge clk) disable iff (!rst_n) match);

endmodule

module rvm_cover_l2_atomic (
    input logic clk,
    input logic rst_n,
    input logic x_valid,
    input logic x_same_dword
);

  cov_amo_forward_same_word: cover property (@(posedge clk) disable iff (!rst_n) x_valid && x_same_dword);

endmodule

module rvm_cover_mem_port (
    input logic clk,
    input logic rst_n,
    input logic rd_pick_valid,
    input logic rd_room,
    input logic rd_id_available
);

  cov_port_sector_limit: cover property (@(posedge clk) disable iff (!rst_n) rd_pick_valid && !rd_room);
  cov_port_read_ids_busy: cover property (@(posedge clk) disable iff (!rst_n)
      rd_pick_valid && !rd_id_available);

endmodule

module rvm_cover_csr (
    input logic clk,
    input logic rst_n,
    input logic record_drop
);

  cov_err_queue_overflow: cover property (@(posedge clk) disable iff (!rst_n) record_drop);

endmodule

bind rvm_mss rvm_cover_mss #(
    .CFG(CFG)
) u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .sm_req_valid(sm_req_valid),
    .sm_req_ready(sm_req_ready),
    .sm_req      (sm_req),
    .sm_rsp_valid(sm_rsp_valid),
    .sm_rsp_ready(sm_rsp_ready),
    .sm_rsp      (sm_rsp),
    .axi_aw_valid(axi_aw_valid),
    .axi_aw_ready(axi_aw_ready),
    .axi_w_valid (axi_w_valid),
    .axi_w_ready (axi_w_ready),
    .axi_w       (axi_w),
    .axi_b_valid (axi_b_valid),
    .axi_b_ready (axi_b_ready),
    .axi_b       (axi_b),
    .axi_ar_valid(axi_ar_valid),
    .axi_ar_ready(axi_ar_ready),
    .axi_r_valid (axi_r_valid),
    .axi_r_ready (axi_r_ready),
    .axi_r       (axi_r),
    .apb_psel    (apb_psel),
    .apb_penable (apb_penable),
    .apb_pwrite  (apb_pwrite),
    .apb_pready  (apb_pready),
    .apb_pslverr (apb_pslverr),
    .irq         (irq)
);

bind rvm_l1_mshr rvm_cover_l1_mshr #(
    .CFG(CFG)
) u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .invalidate (invalidate),
    .alloc      (alloc),
    .alloc_index(alloc_index),
    .free_count (free_count),
    .open_valid(open_valid),
    .open_full (open_full),
    .valid     (valid),
    .closed    (closed),
    .fill_valid(fill_valid),
    .fill_index(fill_index),
    .fill_error(fill_error)
);

bind rvm_l1_scope rvm_cover_l1_scope #(
    .CFG(CFG)
) u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .phase          (phase),
    .phase_release  (FENCE_RELEASE),
    .phase_acquire  (FENCE_ACQUIRE),
    .phase_system   (FENCE_SYSTEM),
    .reads_zero     (reads_zero),
    .writes_zero    (writes_zero),
    .fence_scope    (fence_scope),
    .fence_taken    (fence_taken),
    .fence_error    (fence_error),
    .mode_request   (mode_request),
    .mode_applied   (mode_applied),
    .mode_apply     (mode_apply),
    .l1_idle        (l1_idle)
);

bind rvm_coalescer_ctrl rvm_cover_coalescer u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .take_bad   (take_bad),
    .fence_valid(fence_valid),
    .lreq_valid (lreq_valid),
    .lreq_ready (lreq_ready)
);

bind rvm_l1_sender rvm_cover_l1_sender #(
    .CreditW($bits(credits))
) u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .credits   (credits),
    .head_valid(used != '0)
);

bind rvm_l2_replay rvm_cover_l2_replay #(
    .CFG(CFG)
) u_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .count(count)
);

bind rvm_l2_mshr rvm_cover_l2_mshr #(
    .CFG(CFG)
) u_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .free_valid        (free_valid),
    .match             (match),
    .match_waiters_full(match_waiters_full),
    .cmd_valid         (cmd_valid),
    .cmd_alloc         (cmd_alloc),
    .cmd_index         (cmd_index),
    .cmd_waiter_valid  (cmd_waiter_valid),
    .cmd_waiter_src    (cmd_waiter_src),
    .rd_rsp_valid      (rd_rsp_valid),
    .rd_rsp            (rd_rsp),
    .closed            (u_table.closed),
    .written           (u_written.written)
);

bind rvm_l2_slice rvm_cover_l2_slice u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .t_valid     (t_valid),
    .t_kind      (t_flit.kind),
    .wb_match    (wb_match),
    .mshr_match  (mshr_match),
    .mshr_free   (mshr_free),
    .do_replay   (do_replay),
    .r_valid     (r_valid),
    .data_read   (r_stage.op == DOP_READ || r_stage.op == DOP_RMW || r_stage.op == DOP_ATOMIC),
    .evict       (r_stage.op == DOP_EVICT),
    .read_single (read_single),
    .read_double (read_double),
    .lock_rebuild(lock_rebuild)
);

bind rvm_l2_wbuf rvm_cover_l2_wbuf u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .free_valid(free_valid),
    .match     (match)
);

bind rvm_l2_atomic rvm_cover_l2_atomic u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .x_valid     (x_valid),
    .x_same_dword(x_same_dword)
);

bind rvm_mem_port rvm_cover_mem_port u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .rd_pick_valid  (rd_pick_valid),
    .rd_room        (rd_room),
    .rd_id_available(rd_id_available)
);

bind rvm_csr rvm_cover_csr u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .record_drop(record_drop)
);
