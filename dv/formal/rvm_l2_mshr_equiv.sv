module rvm_l2_mshr_equiv
  import rvm_pkg::*;
#(
    parameter  bit          BEFORE  = 1'b0,
    parameter  int unsigned MSHRS   = 2,
    parameter  int unsigned WAITERS = 2,
    parameter  int unsigned SETS    = 2,
    parameter  int unsigned WAYS    = 2,
    localparam int unsigned IndexW  = $clog2(MSHRS)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [RVM_SLICE_W-1:0] slice_id,

    // set of the pass issued this cycle, and the lookup by the update stage
    input  logic             [ $clog2(SETS)-1:0] next_set,
    input  rvm_line_t                            lookup_line,
    input  logic             [ $clog2(SETS)-1:0] lookup_set,
    output logic                                 match,
    output logic             [RVM_L2_MSHR_W-1:0] match_index,
    output logic                                 match_open,
    output logic                                 match_install,
    output logic                                 match_sys,
    output logic                                 match_waiters_full,
    output rvm_sector_mask_t                     match_readers,
    output logic                                 free_valid,
    output logic             [RVM_L2_MSHR_W-1:0] free_index,
    output logic             [         WAYS-1:0] way_reserved,
    output logic                                 sys_pending,

    // command from the update stage
    input logic                                  cmd_valid,
    input logic                                  cmd_alloc,
    input logic             [        IndexW-1:0] cmd_index,
    input rvm_line_t                             cmd_line,
    input logic             [  $clog2(SETS)-1:0] cmd_set,
    input logic             [  $clog2(WAYS)-1:0] cmd_way,
    input logic                                  cmd_install,
    input logic                                  cmd_sys,
    input rvm_sector_mask_t                      cmd_need,
    input logic                                  cmd_waiter_valid,
    input logic             [      RVM_SM_W-1:0] cmd_waiter_src,
    input logic             [ RVM_FLIT_ID_W-1:0] cmd_waiter_id,
    input rvm_sector_mask_t                      cmd_waiter_sectors,
    input logic                                  cmd_write_valid,
    input logic             [               1:0] cmd_write_sector,
    input rvm_sector_be_t                        cmd_write_mask,
    input rvm_sector_data_t                      cmd_write_data,
    input logic                                  cmd_forward,
    input logic             [RVM_LINE_BYTES-1:0] cmd_forward_mask,
    input rvm_sector_mask_t                      cmd_forward_poison,
    input logic                                  forward_valid,
    input logic             [        IndexW-1:0] forward_index,
    input rvm_sector_data_t [   RVM_SECTORS-1:0] forward_data,
    input logic                                  close_sys,
    input logic                                  issue_hold,

    // requests held for the stager's read
    output logic stage_urgent,

    // memory port
    output logic            rd_req_valid,
    input  logic            rd_req_ready,
    output rvm_mem_rd_req_t rd_req,
    input  logic            rd_rsp_valid,
    input  rvm_mem_rd_rsp_t rd_rsp,

    // install pass, one line at a time
    output logic                                  install_valid,
    input  logic                                  install_issue,
    input  logic                                  install_done,
    input  logic                                  install_retry,
    output rvm_line_t                             install_line,
    output logic             [  $clog2(SETS)-1:0] install_set,
    output logic             [  $clog2(WAYS)-1:0] install_way,
    output logic                                  install_enable,
    output logic                                  install_sys,
    output rvm_sector_mask_t                      install_sectors,
    output rvm_sector_mask_t                      install_dirty,
    output rvm_sector_mask_t                      install_poison,
    output logic             [RVM_LINE_BYTES-1:0] install_failed_bytes,
    output rvm_sector_data_t [   RVM_SECTORS-1:0] install_data,

    // fill responses to the waiters
    output logic                                 fill_valid,
    input  logic                                 fill_ready,
    output logic             [     RVM_SM_W-1:0] fill_dst,
    output logic             [RVM_FLIT_ID_W-1:0] fill_id,
    output logic             [              1:0] fill_sector,
    output rvm_err_e                             fill_status,
    output rvm_sector_data_t                     fill_data,

    // read error records and freed entries
    output logic         err_valid,
    output rvm_err_rec_t err,
    output logic         released
);

  function automatic rvm_cfg_t reduced();
    rvm_cfg_t cfg;
    cfg            = RVM_CFG_SMALL;
    cfg.l2_mshrs   = MSHRS;
    cfg.l2_waiters = WAITERS;
    cfg.l2_sets    = SETS;
    cfg.l2_ways    = WAYS;
    return cfg;
  endfunction

  localparam rvm_cfg_t Cfg = reduced();

  // The slice names only entries that exist, so the index inputs are as wide as the entry count.
  // A wider index would read past the entry arrays, where both sides return undefined values.
  rvm_mem_rd_rsp_t rd_rsp_entry;

  always_comb begin
    rd_rsp_entry      = rd_rsp;
    rd_rsp_entry.mshr = RVM_L2_MSHR_W'(rd_rsp.mshr[IndexW-1:0]);
  end

  if (BEFORE) begin : g_before
    rvm_l2_mshr_before #(
        .CFG(Cfg)
    ) u_mshr (
        .clk                 (clk),
        .rst_n               (rst_n),
        .slice_id            (slice_id),
        .next_set            (next_set),
        .lookup_line         (lookup_line),
        .lookup_set          (lookup_set),
        .match               (match),
        .match_index         (match_index),
        .match_open          (match_open),
        .match_install       (match_install),
        .match_sys           (match_sys),
        .match_waiters_full  (match_waiters_full),
        .match_readers       (match_readers),
        .free_valid          (free_valid),
        .free_index          (free_index),
        .way_reserved        (way_reserved),
        .sys_pending         (sys_pending),
        .cmd_valid           (cmd_valid),
        .cmd_alloc           (cmd_alloc),
        .cmd_index           (RVM_L2_MSHR_W'(cmd_index)),
        .cmd_line            (cmd_line),
        .cmd_set             (cmd_set),
        .cmd_way             (cmd_way),
        .cmd_install         (cmd_install),
        .cmd_sys             (cmd_sys),
        .cmd_need            (cmd_need),
        .cmd_waiter_valid    (cmd_waiter_valid),
        .cmd_waiter_src      (cmd_waiter_src),
        .cmd_waiter_id       (cmd_waiter_id),
        .cmd_waiter_sectors  (cmd_waiter_sectors),
        .cmd_write_valid     (cmd_write_valid),
        .cmd_write_sector    (cmd_write_sector),
        .cmd_write_mask      (cmd_write_mask),
        .cmd_write_data      (cmd_write_data),
        .cmd_forward         (cmd_forward),
        .cmd_forward_mask    (cmd_forward_mask),
        .cmd_forward_poison  (cmd_forward_poison),
        .forward_valid       (forward_valid),
        .forward_index       (RVM_L2_MSHR_W'(forward_index)),
        .forward_data        (forward_data),
        .close_sys           (close_sys),
        .issue_hold          (issue_hold),
        .stage_urgent        (stage_urgent),
        .rd_req_valid        (rd_req_valid),
        .rd_req_ready        (rd_req_ready),
        .rd_req              (rd_req),
        .rd_rsp_valid        (rd_rsp_valid),
        .rd_rsp              (rd_rsp_entry),
        .install_valid       (install_valid),
        .install_issue       (install_issue),
        .install_done        (install_done),
        .install_retry       (install_retry),
        .install_line        (install_line),
        .install_set         (install_set),
        .install_way         (install_way),
        .install_enable      (install_enable),
        .install_sys         (install_sys),
        .install_sectors     (install_sectors),
        .install_dirty       (install_dirty),
        .install_poison      (install_poison),
        .install_failed_bytes(install_failed_bytes),
        .install_data        (install_data),
        .fill_valid          (fill_valid),
        .fill_ready          (fill_ready),
        .fill_dst            (fill_dst),
        .fill_id             (fill_id),
        .fill_sector         (fill_sector),
        .fill_status         (fill_status),
        .fill_data           (fill_data),
        .err_valid           (err_valid),
        .err                 (err),
        .released            (released)
    );
  end else begin : g_split
    rvm_l2_mshr #(
        .CFG(Cfg)
    ) u_mshr (
        .clk                 (clk),
        .rst_n               (rst_n),
        .slice_id            (slice_id),
        .next_set            (next_set),
        .lookup_line         (lookup_line),
        .lookup_set          (lookup_set),
        .match               (match),
        .match_index         (match_index),
        .match_open          (match_open),
        .match_install       (match_install),
        .match_sys           (match_sys),
        .match_waiters_full  (match_waiters_full),
        .match_readers       (match_readers),
        .free_valid          (free_valid),
        .free_index          (free_index),
        .way_reserved        (way_reserved),
        .sys_pending         (sys_pending),
        .cmd_valid           (cmd_valid),
        .cmd_alloc           (cmd_alloc),
        .cmd_index           (RVM_L2_MSHR_W'(cmd_index)),
        .cmd_line            (cmd_line),
        .cmd_set             (cmd_set),
        .cmd_way             (cmd_way),
        .cmd_install         (cmd_install),
        .cmd_sys             (cmd_sys),
        .cmd_need            (cmd_need),
        .cmd_waiter_valid    (cmd_waiter_valid),
        .cmd_waiter_src      (cmd_waiter_src),
        .cmd_waiter_id       (cmd_waiter_id),
        .cmd_waiter_sectors  (cmd_waiter_sectors),
        .cmd_write_valid     (cmd_write_valid),
        .cmd_write_sector    (cmd_write_sector),
        .cmd_write_mask      (cmd_write_mask),
        .cmd_write_data      (cmd_write_data),
        .cmd_forward         (cmd_forward),
        .cmd_forward_mask    (cmd_forward_mask),
        .cmd_forward_poison  (cmd_forward_poison),
        .forward_valid       (forward_valid),
        .forward_index       (RVM_L2_MSHR_W'(forward_index)),
        .forward_data        (forward_data),
        .close_sys           (close_sys),
        .issue_hold          (issue_hold),
        .stage_urgent        (stage_urgent),
        .rd_req_valid        (rd_req_valid),
        .rd_req_ready        (rd_req_ready),
        .rd_req              (rd_req),
        .rd_rsp_valid        (rd_rsp_valid),
        .rd_rsp              (rd_rsp_entry),
        .install_valid       (install_valid),
        .install_issue       (install_issue),
        .install_done        (install_done),
        .install_retry       (install_retry),
        .install_line        (install_line),
        .install_set         (install_set),
        .install_way         (install_way),
        .install_enable      (install_enable),
        .install_sys         (install_sys),
        .install_sectors     (install_sectors),
        .install_dirty       (install_dirty),
        .install_poison      (install_poison),
        .install_failed_bytes(install_failed_bytes),
        .install_data        (install_data),
        .fill_valid          (fill_valid),
        .fill_ready          (fill_ready),
        .fill_dst            (fill_dst),
        .fill_id             (fill_id),
        .fill_sector         (fill_sector),
        .fill_status         (fill_status),
        .fill_data           (fill_data),
        .err_valid           (err_valid),
        .err                 (err),
        .released            (released)
    );
  end

endmodule
