module rvm_l2_result
  import rvm_pkg::*;
  import rvm_l2_pkg::*;
#(
    parameter  rvm_cfg_t    CFG     = RVM_CFG_DEFAULT,
    parameter  int unsigned LOCK_W  = 3,
    localparam int unsigned SetW    = $clog2(CFG.l2_sets),
    localparam int unsigned WayW    = $clog2(CFG.l2_ways),
    localparam type         stage_t = rvm_l2_slice_types#(CFG, LOCK_W)::stage_t
) (
    input logic clk,
    input logic rst_n,

    // pass from the update stage
    input logic                               t_next_valid,
    input stage_t                             t_next,
    input rvm_sector_data_t [RVM_SECTORS-1:0] t_write_data,

    // data and result stages
    output logic   d_valid,
    output stage_t d_stage,
    output logic   r_valid,
    output stage_t r_stage,

    // data array
    input  rvm_sector_data_t [RVM_SECTORS-1:0] array_read,
    input  logic             [RVM_SECTORS-1:0] array_single,
    input  logic             [RVM_SECTORS-1:0] array_double,
    output logic                               array_valid,
    output logic                               array_write,
    output logic             [       SetW-1:0] array_set,
    output logic             [       WayW-1:0] array_way,
    output rvm_sector_mask_t                   array_sectors,
    output rvm_sector_data_t [RVM_SECTORS-1:0] array_write_data,
    output logic                               array_write_valid,

    // read checks of the result stage
    output rvm_sector_mask_t checked,
    output logic             read_single,
    output logic             read_double,
    output rvm_sector_data_t result_read,
    output logic             result_single,
    output logic             result_double,
    output logic             result_poison,
    output rvm_sector_data_t result_write_data,
    output rvm_sector_data_t merged,

    // lock table
    input  logic       lock_result_clean,
    input  logic       lock_result_poison,
    output logic       lock_result_rmw,
    output logic       lock_result_fix_read,
    output logic       lock_result_merge,
    output logic       correct_valid,
    output logic [1:0] correct_sector,
    output logic       correct_poison,
    output logic       correct_clean,
    output logic       correct_double,
    output logic       correct_scrub,

    // atomic result slot and write-through
    input  logic                               amo_result_valid,
    input  logic             [       SetW-1:0] amo_result_set,
    input  logic             [       WayW-1:0] amo_result_way,
    input  logic             [            1:0] amo_result_sector,
    input  rvm_sector_data_t                   amo_result_data,
    input  logic                               through_valid,
    input  logic             [RVM_L2_WB_W-1:0] through_index,
    input  logic             [            1:0] through_sector,
    input  rvm_sector_data_t                   through_data,
    input  logic                               through_poison,
    output logic                               amo_op_valid,

    // write-back buffer line write and forwarding
    input  rvm_sector_data_t [RVM_SECTORS-1:0] install_data,
    output logic                               wb_line_valid,
    output logic             [RVM_L2_WB_W-1:0] wb_line_index,
    output rvm_sector_mask_t                   wb_line_sectors,
    output rvm_sector_data_t [RVM_SECTORS-1:0] wb_line_data,
    output rvm_sector_mask_t                   wb_line_poison,
    output logic                               wb_forward_read,
    output logic                               mshr_forward_valid,

    // responses
    input  logic                               amo_rsp_poison,
    input  logic                               amo_rsp_write_error,
    output logic                               job_valid,
    output rvm_sector_mask_t                   job_sectors,
    output rvm_err_e         [RVM_SECTORS-1:0] job_status,
    output rvm_err_e                           amo_rsp_status,
    output logic             [            1:0] jobs_later,

    // scrubber
    output logic scrub_result
);

  rvm_sector_data_t [RVM_SECTORS-1:0] d_write_data;
  logic             [            1:0] error_sector;
  logic                               fresh_double;

  // data stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
      r_valid <= 1'b0;
    end else begin
      d_valid <= t_next_valid;
      r_valid <= d_valid;
    end
  end

  // the data stage takes every pass without an enable, because the valid is decided late and
  // the write data is wide. Its fields are used only with d_valid
  always_ff @(posedge clk) begin
    d_stage      <= t_next;
    d_write_data <= t_write_data;
    if (d_valid) r_stage <= d_stage;
  end

  // results are written in the data stage slot left empty for them
  always_comb begin
    array_valid      = d_valid && d_stage.access;
    array_write      = d_stage.write;
    array_set        = d_stage.set;
    array_way        = d_stage.way;
    array_sectors    = d_stage.sectors;
    array_write_data = d_write_data;
    if (amo_result_valid) begin
      array_valid   = 1'b1;
      array_write   = 1'b1;
      array_set     = amo_result_set;
      array_way     = amo_result_way;
      array_sectors = RVM_SECTORS'(1) << amo_result_sector;
      for (int s = 0; s < RVM_SECTORS; s++) array_write_data[s] = amo_result_data;
    end
  end

  assign array_write_valid = array_valid && array_write;
  assign wb_forward_read   = d_valid && d_stage.forward;
  assign jobs_later        = 2'(d_valid && d_stage.job) + 2'(r_valid && r_stage.job);

  // result stage
  always_ff @(posedge clk) begin
    if (d_valid) result_write_data <= d_write_data[d_stage.sector];
  end

  // merge and check
  always_comb begin
    for (int b = 0; b < RVM_SECTOR_BYTES; b++) begin
      merged[8*b+:8] = r_stage.byte_mask[b] ? result_write_data[8*b+:8]
                                            : array_read[r_stage.sector][8*b+:8];
    end
    // a victim is read whole, but only its dirty sectors count
    checked      = r_stage.op == DOP_EVICT ? r_stage.wb_sectors : r_stage.sectors;
    read_single  = 1'b0;
    read_double  = 1'b0;
    error_sector = '0;
    for (int s = RVM_SECTORS - 1; s >= 0; s--) begin
      if (checked[s] && (array_single[s] || array_double[s])) error_sector = 2'(s);
      if (checked[s] && array_single[s]) read_single = 1'b1;
      if (checked[s] && array_double[s]) read_double = 1'b1;
    end
    fresh_double = read_double && !r_stage.poison[error_sector];
  end

  assign result_read = array_read[r_stage.sector];
  assign result_single = array_single[r_stage.sector];
  assign result_double = array_double[r_stage.sector];
  assign result_poison = r_stage.poison[r_stage.sector];

  // lock table
  assign lock_result_rmw = r_valid && r_stage.op == DOP_RMW;
  assign lock_result_fix_read = r_valid && r_stage.op == DOP_FIX_READ;
  assign lock_result_merge = r_valid && r_stage.lock_merge;
  assign correct_valid        = r_valid && (r_stage.op == DOP_READ || r_stage.op == DOP_ATOMIC
                                            || r_stage.op == DOP_SCRUB)
                              && (read_single || fresh_double);
  assign correct_sector = error_sector;
  assign correct_poison = r_stage.poison[error_sector];
  assign correct_clean = r_stage.op == DOP_ATOMIC && r_stage.clean && array_double[error_sector];
  assign correct_double = array_double[error_sector];
  assign correct_scrub = r_stage.op == DOP_SCRUB;

  // other result stage consumers
  assign amo_op_valid = r_valid && r_stage.op == DOP_ATOMIC;
  assign mshr_forward_valid = r_valid && r_stage.forward;
  assign scrub_result = r_valid && r_stage.op == DOP_SCRUB;

  // responses
  assign job_valid = r_valid && r_stage.job;
  assign job_sectors = r_stage.job_kind == RVM_RSP_FILL ? r_stage.job_sectors : '0;

  always_comb begin
    for (int s = 0; s < RVM_SECTORS; s++) begin
      job_status[s] = r_stage.job_status[s];
      if (r_stage.op == DOP_READ && array_double[s]) job_status[s] = RVM_ERR_DATA;
    end
    if (r_stage.op == DOP_RMW && (r_stage.poison[r_stage.sector]
        || (array_double[r_stage.sector] && !lock_result_clean))) begin
      job_status[0] = RVM_ERR_WRITE;
    end
    if (r_stage.lock_merge && lock_result_poison) job_status[0] = RVM_ERR_WRITE;
  end

  assign amo_rsp_status = amo_rsp_poison ? RVM_ERR_DATA
                        : amo_rsp_write_error ? RVM_ERR_WRITE : RVM_ERR_NONE;

  // the result of a system-shared atomic arrives when the result stage is empty
  always_comb begin
    wb_line_valid = r_valid && r_stage.wb_line;
    wb_line_index = r_stage.wb_index;
    wb_line_sectors = '1;
    wb_line_data = r_stage.wb_from_install ? install_data : array_read;
    wb_line_poison = r_stage.wb_from_install ? '0
                   : (r_stage.poison | array_double) & r_stage.wb_sectors;
    if (through_valid) begin
      wb_line_valid   = 1'b1;
      wb_line_index   = through_index;
      wb_line_sectors = RVM_SECTORS'(1) << through_sector;
      wb_line_poison  = RVM_SECTORS'(through_poison) << through_sector;
      for (int s = 0; s < RVM_SECTORS; s++) wb_line_data[s] = through_data;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) amo_result_valid |-> !(d_valid && d_stage.access))
  else $error("rvm_l2_result: atomic result met a data stage access");
  assert property (@(posedge clk) disable iff (!rst_n) through_valid |-> !(r_valid && r_stage.wb_line))
  else $error("rvm_l2_result: atomic write-through met a buffer line write");
`endif

endmodule
