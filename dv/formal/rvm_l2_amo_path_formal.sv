module rvm_l2_amo_path_formal
  import rvm_pkg::*;
#(
    parameter int unsigned SETS  = 4,
    parameter int unsigned WAYS  = 4,
    parameter int unsigned SLOTS = 4
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      issue,
    input logic                                      issue_pair,
    input logic                                      issue_sys,
    input logic                                      dropped,
    input rvm_line_t                                 lookup_line,
    input logic             [ $clog2(SETS)-1:0]      lookup_set,
    input logic             [ $clog2(SETS)-1:0]      next_set,
    input logic             [              1:0]      lookup_sector,
    input logic                                      update_valid,
    input logic             [ $clog2(WAYS)-1:0]      update_way,
    input logic                                      op_valid,
    input logic             [ $clog2(SETS)-1:0]      op_set,
    input logic             [ $clog2(WAYS)-1:0]      op_way,
    input logic             [              1:0]      op_sector,
    input rvm_line_t                                 op_line,
    input rvm_amo_e                                  op_amo,
    input logic                                      op_wide,
    input logic             [              1:0]      op_lanes,
    input logic             [              1:0][2:0] op_word,
    input rvm_sector_data_t                          op_operands,
    input rvm_sector_data_t                          op_sector_data,
    input logic                                      op_read,
    input logic                                      op_poison,
    input logic                                      op_read_double,
    input logic                                      op_clean,
    input logic             [     RVM_SM_W-1:0]      op_src,
    input logic             [RVM_FLIT_ID_W-1:0]      op_id,
    input rvm_warp_t                                 op_warp,
    input logic                                      op_through,
    input logic             [  RVM_L2_WB_W-1:0]      op_wb_index,
    input logic                                      read_correct_valid,
    input logic             [              1:0]      read_correct_sector,
    input logic                                      read_correct_poison,
    input logic                                      read_correct_clean,
    input logic                                      read_correct_double,
    input logic                                      read_correct_scrub,
    input logic                                      scrub_read,
    input logic                                      correct_dropped,
    input logic                                      access_valid,
    input logic             [ $clog2(SETS)-1:0]      access_set,
    input logic             [ $clog2(WAYS)-1:0]      access_way,
    input rvm_sector_mask_t                          access_sectors,
    input logic             [             15:0]      through_done,
    input logic             [             15:0]      through_failed,
    input logic                                      rsp_ready
);

  function automatic rvm_cfg_t reduced();
    rvm_cfg_t cfg;
    cfg = RVM_CFG_SMALL;
    cfg.l2_sets = SETS;
    cfg.l2_ways = WAYS;
    return cfg;
  endfunction

  localparam rvm_cfg_t Cfg = reduced();
  localparam int unsigned SetW = $clog2(SETS);
  localparam int unsigned WayW = $clog2(WAYS);
  localparam int unsigned History = 6;
  localparam int unsigned Fixes = 4;

  logic                                       admit_ok;
  logic                                       admit_sys_ok;
  logic                                       bubble;
  rvm_line_t                                  bubble_line;
  logic             [              1:0]       bubble_sector;
  logic                                       bubble_pass;
  logic                                       line_hit;
  logic             [         WAYS-1:0]       held_ways;
  logic             [         WAYS-1:0]       follow_ways;
  logic                                       result_valid;
  logic             [         SetW-1:0]       result_set;
  logic             [         WayW-1:0]       result_way;
  logic             [              1:0]       result_sector;
  rvm_sector_data_t                           result_data;
  logic             [              3:0]       busy_valid;
  rvm_l2_amo_key_t                            busy_key              [4];
  logic                                       correct_valid;
  rvm_line_t                                  correct_line;
  logic             [         SetW-1:0]       correct_set;
  logic             [         WayW-1:0]       correct_way;
  logic             [              1:0]       correct_sector;
  logic                                       correct_poison;
  logic                                       correct_clean;
  logic                                       correct_double;
  logic                                       correct_scrub;
  logic                                       through_valid;
  logic             [  RVM_L2_WB_W-1:0]       through_index;
  logic             [              1:0]       through_sector;
  rvm_sector_data_t                           through_data;
  logic                                       through_poison;
  logic                                       through_drop;
  logic                                       through_release;
  logic             [  RVM_L2_WB_W-1:0]       through_release_index;
  logic                                       rsp_valid;
  logic             [     RVM_SM_W-1:0]       rsp_src;
  logic             [RVM_FLIT_ID_W-1:0]       rsp_id;
  rvm_warp_t                                  rsp_warp;
  logic             [              1:0][63:0] rsp_old;
  logic                                       rsp_poison;
  logic                                       rsp_write_error;
  logic                                       idle;

  rvm_l2_amo_path #(
      .CFG  (Cfg),
      .SLOTS(SLOTS)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .admit_ok             (admit_ok),
      .admit_sys_ok         (admit_sys_ok),
      .bubble               (bubble),
      .issue                (issue),
      .issue_pair           (issue_pair),
      .issue_sys            (issue_sys),
      .dropped              (dropped),
      .bubble_line          (bubble_line),
      .bubble_sector        (bubble_sector),
      .bubble_pass          (bubble_pass),
      .lookup_line          (lookup_line),
      .lookup_set           (lookup_set),
      .next_set             (next_set),
      .lookup_sector        (lookup_sector),
      .update_valid         (update_valid),
      .update_way           (update_way),
      .line_hit             (line_hit),
      .held_ways            (held_ways),
      .follow_ways          (follow_ways),
      .op_valid             (op_valid),
      .op_set               (op_set),
      .op_way               (op_way),
      .op_sector            (op_sector),
      .op_line              (op_line),
      .op_amo               (op_amo),
      .op_wide              (op_wide),
      .op_lanes             (op_lanes),
      .op_word              (op_word),
      .op_operands          (op_operands),
      .op_sector_data       (op_sector_data),
      .op_read              (op_read),
      .op_poison            (op_poison),
      .op_read_double       (op_read_double),
      .op_clean             (op_clean),
      .op_src               (op_src),
      .op_id                (op_id),
      .op_warp              (op_warp),
      .op_through           (op_through),
      .op_wb_index          (op_wb_index),
      .result_valid         (result_valid),
      .result_set           (result_set),
      .result_way           (result_way),
      .result_sector        (result_sector),
      .result_data          (result_data),
      .busy_valid           (busy_valid),
      .busy_key             (busy_key),
      .read_correct_valid   (read_correct_valid),
      .read_correct_sector  (read_correct_sector),
      .read_correct_poison  (read_correct_poison),
      .read_correct_clean   (read_correct_clean),
      .read_correct_double  (read_correct_double),
      .read_correct_scrub   (read_correct_scrub),
      .scrub_read           (scrub_read),
      .correct_valid        (correct_valid),
      .correct_line         (correct_line),
      .correct_set          (correct_set),
      .correct_way          (correct_way),
      .correct_sector       (correct_sector),
      .correct_poison       (correct_poison),
      .correct_clean        (correct_clean),
      .correct_double       (correct_double),
      .correct_scrub        (correct_scrub),
      .correct_dropped      (correct_dropped),
      .access_valid         (access_valid),
      .access_set           (access_set),
      .access_way           (access_way),
      .access_sectors       (access_sectors),
      .through_valid        (through_valid),
      .through_index        (through_index),
      .through_sector       (through_sector),
      .through_data         (through_data),
      .through_poison       (through_poison),
      .through_drop         (through_drop),
      .through_done         (through_done),
      .through_failed       (through_failed),
      .through_release      (through_release),
      .through_release_index(through_release_index),
      .rsp_valid            (rsp_valid),
      .rsp_ready            (rsp_ready),
      .rsp_src              (rsp_src),
      .rsp_id               (rsp_id),
      .rsp_warp             (rsp_warp),
      .rsp_old              (rsp_old),
      .rsp_poison           (rsp_poison),
      .rsp_write_error      (rsp_write_error),
      .idle                 (idle)
  );

`ifdef FORMAL
  `include "rvm_formal_reset.svh"
`endif

  // entries and early compares of the unit
  logic [History-1:0]           recent;
  logic [History-1:0][SetW-1:0] recent_set;
  logic [History-1:0][WayW-1:0] recent_way;
  logic [History-1:0]           recent_match;
  logic [  Fixes-1:0]           fix_held;
  logic [  Fixes-1:0][SetW-1:0] fix_held_set;
  logic [  Fixes-1:0][WayW-1:0] fix_held_way;
  logic [  Fixes-1:0]           fix_match;

  assign recent       = u_dut.recent;
  assign recent_set   = u_dut.recent_set;
  assign recent_way   = u_dut.recent_way;
  assign recent_match = u_dut.recent_match;
  assign fix_held     = u_dut.fix_held;
  assign fix_held_set = u_dut.fix_held_set;
  assign fix_held_way = u_dut.fix_held_way;
  assign fix_match    = u_dut.fix_match;

  // held ways from the direct set compares
  logic [WAYS-1:0] expected_ways;

  always_comb begin
    expected_ways = '0;
    for (int i = 0; i < History; i++) begin
      if (recent[i] && recent_set[i] == lookup_set) expected_ways[recent_way[i]] = 1'b1;
    end
    for (int i = 0; i < Fixes; i++) begin
      if (fix_held[i] && fix_held_set[i] == lookup_set) expected_ways[fix_held_way[i]] = 1'b1;
    end
  end

  // lookup set follows the issued set
  // The slice loads lookup_set from next_set in every cycle and resets it, so the relation is
  // assumed only when the cycle before was out of reset as well.
  logic [SetW-1:0] next_set_before;
  logic            running_before;

  always_ff @(posedge clk) begin
    next_set_before <= next_set;
    running_before  <= rst_n;
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n && running_before) assume (lookup_set == next_set_before);
  end

  // early compares
  for (genvar i = 0; i < History; i++) begin : g_recent
    assert property (@(posedge clk)
        !rst_n || !recent[i] || recent_match[i] == (recent_set[i] == lookup_set));
  end
  for (genvar i = 0; i < Fixes; i++) begin : g_fix
    assert property (@(posedge clk)
        !rst_n || !fix_held[i] || fix_match[i] == (fix_held_set[i] == lookup_set));
  end

  // held ways
  assert property (@(posedge clk) !rst_n || held_ways == expected_ways);
`endif

endmodule
