module rvm_l2_mshr
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [RVM_SLICE_W-1:0] slice_id,

    // set of the pass issued this cycle, and the lookup by the update stage
    input  logic             [$clog2(CFG.l2_sets)-1:0] next_set,
    input  rvm_line_t                                  lookup_line,
    input  logic             [$clog2(CFG.l2_sets)-1:0] lookup_set,
    output logic                                       match,
    output logic             [      RVM_L2_MSHR_W-1:0] match_index,
    output logic                                       match_open,
    output logic                                       match_install,
    output logic                                       match_sys,
    output logic                                       match_waiters_full,
    output rvm_sector_mask_t                           match_readers,
    output logic                                       free_valid,
    output logic             [      RVM_L2_MSHR_W-1:0] free_index,
    output logic             [        CFG.l2_ways-1:0] way_reserved,
    output logic                                       sys_pending,

    // command from the update stage
    input logic                                       cmd_valid,
    input logic                                       cmd_alloc,
    input logic             [      RVM_L2_MSHR_W-1:0] cmd_index,
    input rvm_line_t                                  cmd_line,
    input logic             [$clog2(CFG.l2_sets)-1:0] cmd_set,
    input logic             [$clog2(CFG.l2_ways)-1:0] cmd_way,
    input logic                                       cmd_install,
    input logic                                       cmd_sys,
    input rvm_sector_mask_t                           cmd_need,
    input logic                                       cmd_waiter_valid,
    input logic             [           RVM_SM_W-1:0] cmd_waiter_src,
    input logic             [      RVM_FLIT_ID_W-1:0] cmd_waiter_id,
    input rvm_sector_mask_t                           cmd_waiter_sectors,
    input logic                                       cmd_write_valid,
    input logic             [                    1:0] cmd_write_sector,
    input rvm_sector_be_t                             cmd_write_mask,
    input rvm_sector_data_t                           cmd_write_data,
    input logic                                       cmd_forward,
    input logic             [     RVM_LINE_BYTES-1:0] cmd_forward_mask,
    input rvm_sector_mask_t                           cmd_forward_poison,
    input logic                                       forward_valid,
    input logic             [      RVM_L2_MSHR_W-1:0] forward_index,
    input rvm_sector_data_t [        RVM_SECTORS-1:0] forward_data,
    input logic                                       close_sys,
    input logic                                       issue_hold,

    // the stager's read has waited long for the line buffer, and requests are held
    output logic stage_urgent,

    // memory port
    output logic            rd_req_valid,
    input  logic            rd_req_ready,
    output rvm_mem_rd_req_t rd_req,
    input  logic            rd_rsp_valid,
    input  rvm_mem_rd_rsp_t rd_rsp,

    // install pass, one line at a time
    output logic                                       install_valid,
    input  logic                                       install_issue,
    input  logic                                       install_done,
    input  logic                                       install_retry,
    output rvm_line_t                                  install_line,
    output logic             [$clog2(CFG.l2_sets)-1:0] install_set,
    output logic             [$clog2(CFG.l2_ways)-1:0] install_way,
    output logic                                       install_enable,
    output logic                                       install_sys,
    output rvm_sector_mask_t                           install_sectors,
    output rvm_sector_mask_t                           install_dirty,
    output rvm_sector_mask_t                           install_poison,
    output logic             [     RVM_LINE_BYTES-1:0] install_failed_bytes,
    output rvm_sector_data_t [        RVM_SECTORS-1:0] install_data,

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

  localparam int unsigned WaiterW = $clog2(CFG.l2_waiters);
  localparam int unsigned CountW = $clog2(CFG.l2_waiters + 1);
  localparam int unsigned WaiterRecW = RVM_SM_W + RVM_FLIT_ID_W + RVM_SECTORS;

  // table to responder
  logic                                         merge_valid;
  logic                                         merge_reading;
  rvm_sector_data_t [          RVM_SECTORS-1:0] merge_read_data;
  logic                                         waiter_write;
  logic             [RVM_L2_MSHR_W+WaiterW-1:0] waiter_write_addr;
  logic             [           WaiterRecW-1:0] waiter_write_data;
  logic             [         CFG.l2_mshrs-1:0] finished;
  logic             [         CFG.l2_mshrs-1:0] missing;
  logic                                         finish_urgent;
  logic                                         pick_new;
  logic             [        RVM_L2_MSHR_W-1:0] pick_next;
  logic                                         pick_drop;
  logic             [        RVM_L2_MSHR_W-1:0] pick_index;
  rvm_line_t                                    pick_line;
  logic             [  $clog2(CFG.l2_sets)-1:0] pick_set;
  logic             [  $clog2(CFG.l2_ways)-1:0] pick_way;
  logic                                         pick_sys;
  logic                                         pick_install;
  logic                                         stage_installed;
  logic             [        RVM_L2_MSHR_W-1:0] stage_index;
  logic             [       RVM_LINE_BYTES-1:0] stage_written;
  rvm_sector_mask_t                             stage_arrived;
  rvm_sector_mask_t                             stage_failed;
  rvm_sector_mask_t                             stage_poison;
  logic             [               CountW-1:0] stage_waiters;
  logic             [        RVM_L2_MSHR_W-1:0] walk_index;
  logic             [               CountW-1:0] walk_waiters;
  logic                                         stage_read;

  // responder state for the table's checks
  logic                                         pick_valid;
  logic                                         take;
  logic                                         stage_busy;
  logic                                         stage_load;
  logic                                         stage_install;
  logic                                         walk_valid;

  rvm_l2_mshr_table #(
      .CFG(CFG)
  ) u_table (
      .clk               (clk),
      .rst_n             (rst_n),
      .slice_id          (slice_id),
      .next_set          (next_set),
      .lookup_line       (lookup_line),
      .lookup_set        (lookup_set),
      .match             (match),
      .match_index       (match_index),
      .match_open        (match_open),
      .match_install     (match_install),
      .match_sys         (match_sys),
      .match_waiters_full(match_waiters_full),
      .match_readers     (match_readers),
      .free_valid        (free_valid),
      .free_index        (free_index),
      .way_reserved      (way_reserved),
      .sys_pending       (sys_pending),
      .cmd_valid         (cmd_valid),
      .cmd_alloc         (cmd_alloc),
      .cmd_index         (cmd_index),
      .cmd_line          (cmd_line),
      .cmd_set           (cmd_set),
      .cmd_way           (cmd_way),
      .cmd_install       (cmd_install),
      .cmd_sys           (cmd_sys),
      .cmd_need          (cmd_need),
      .cmd_waiter_valid  (cmd_waiter_valid),
      .cmd_waiter_src    (cmd_waiter_src),
      .cmd_waiter_id     (cmd_waiter_id),
      .cmd_waiter_sectors(cmd_waiter_sectors),
      .cmd_write_valid   (cmd_write_valid),
      .cmd_forward       (cmd_forward),
      .cmd_forward_poison(cmd_forward_poison),
      .close_sys         (close_sys),
      .issue_hold        (issue_hold),
      .merge_valid       (merge_valid),
      .rd_req_valid      (rd_req_valid),
      .rd_req_ready      (rd_req_ready),
      .rd_req            (rd_req),
      .rd_rsp_valid      (rd_rsp_valid),
      .rd_rsp            (rd_rsp),
      .waiter_write      (waiter_write),
      .waiter_write_addr (waiter_write_addr),
      .waiter_write_data (waiter_write_data),
      .finished          (finished),
      .missing           (missing),
      .finish_urgent     (finish_urgent),
      .pick_new          (pick_new),
      .pick_next         (pick_next),
      .pick_drop         (pick_drop),
      .pick_index        (pick_index),
      .pick_line         (pick_line),
      .pick_set          (pick_set),
      .pick_way          (pick_way),
      .pick_sys          (pick_sys),
      .pick_install      (pick_install),
      .stage_installed   (stage_installed),
      .stage_index       (stage_index),
      .stage_arrived     (stage_arrived),
      .stage_failed      (stage_failed),
      .stage_poison      (stage_poison),
      .stage_waiters     (stage_waiters),
      .walk_finish       (released),
      .walk_index        (walk_index),
      .walk_waiters      (walk_waiters),
      .pick_valid        (pick_valid),
      .take              (take),
      .stage_busy        (stage_busy),
      .stage_read        (stage_read),
      .stage_install     (stage_install),
      .walk_valid        (walk_valid),
      .install_line      (install_line),
      .install_set       (install_set),
      .install_way       (install_way),
      .install_sys       (install_sys),
      .err_valid         (err_valid),
      .err               (err)
  );

  rvm_l2_mshr_written #(
      .CFG(CFG)
  ) u_written (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .cmd_alloc(cmd_alloc),
      .cmd_index(cmd_index),
      .cmd_write_valid(cmd_write_valid),
      .cmd_write_sector(cmd_write_sector),
      .cmd_write_mask(cmd_write_mask),
      .cmd_forward(cmd_forward),
      .cmd_forward_mask(cmd_forward_mask),
      .stage_load(stage_load),
      .stage_index(stage_index),
      .stage_written(stage_written)
  );

  // merge buffer, read-modify-write of one sector. bytes forwarded from the write-back buffer
  // fill every sector of a new entry
  rvm_l2_line_buffer #(
      .ENTRIES(CFG.l2_mshrs)
  ) u_merge (
      .clk          (clk),
      .rst_n        (rst_n),
      .merge_valid  (merge_valid),
      .merge_index  (cmd_index),
      .merge_sector (cmd_write_sector),
      .merge_mask   (cmd_write_mask),
      .merge_data   (cmd_write_data),
      .merge_reading(merge_reading),
      .line_valid   (forward_valid),
      .line_index   (forward_index),
      .line_sectors ('1),
      .line_data    (forward_data),
      .read_valid   (stage_read),
      .read_index   (stage_index),
      .read_data    (merge_read_data)
  );

  rvm_l2_mshr_fill #(
      .CFG(CFG)
  ) u_fill (
      .clk                 (clk),
      .rst_n               (rst_n),
      .finished            (finished),
      .missing             (missing),
      .pick_new            (pick_new),
      .pick_next           (pick_next),
      .pick_drop           (pick_drop),
      .pick_index          (pick_index),
      .pick_line           (pick_line),
      .pick_set            (pick_set),
      .pick_way            (pick_way),
      .pick_sys            (pick_sys),
      .pick_install        (pick_install),
      .stage_installed     (stage_installed),
      .stage_index         (stage_index),
      .stage_written       (stage_written),
      .stage_arrived       (stage_arrived),
      .stage_failed        (stage_failed),
      .stage_poison        (stage_poison),
      .stage_waiters       (stage_waiters),
      .walk_finish         (released),
      .walk_index          (walk_index),
      .walk_waiters        (walk_waiters),
      .close_sys           (close_sys),
      .pick_valid          (pick_valid),
      .take                (take),
      .stage_busy          (stage_busy),
      .stage_load          (stage_load),
      .stage_install       (stage_install),
      .walk_valid          (walk_valid),
      .waiter_write        (waiter_write),
      .waiter_write_addr   (waiter_write_addr),
      .waiter_write_data   (waiter_write_data),
      .rd_rsp_valid        (rd_rsp_valid),
      .rd_rsp_mshr         (rd_rsp.mshr),
      .rd_rsp_sector       (rd_rsp.sector),
      .rd_rsp_data         (rd_rsp.data),
      .merge_reading       (merge_reading),
      .stage_read          (stage_read),
      .finish_urgent       (finish_urgent),
      .stage_urgent        (stage_urgent),
      .merge_read_data     (merge_read_data),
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
      .fill_data           (fill_data)
  );

endmodule
