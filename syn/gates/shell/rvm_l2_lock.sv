module rvm_l2_lock
  import rvm_pkg::*;
  import rvm_l2_pkg::*;
#(
    parameter rvm_cfg_t    CFG   = RVM_CFG_DEFAULT,
    parameter int unsigned LOCKS = 8
) (
    input logic clk,
    input logic rst_n,

    // lookups of the pass in the update stage
    input  rvm_line_t                           lookup_line,
    input  logic      [$clog2(CFG.l2_sets)-1:0] lookup_set,
    output logic                                line_hit,
    output logic      [        CFG.l2_ways-1:0] held_ways,
    output logic                                free_valid,
    output logic      [      $clog2(LOCKS)-1:0] free_index,

    // lock pass issue
    output logic                           pick_valid,
    output logic [      $clog2(LOCKS)-1:0] pick,
    output logic [$clog2(CFG.l2_sets)-1:0] pick_set,
    input  logic                           pick_take,

    // lock pass in the update stage
    input  logic                                       pass_valid,
    input  logic             [      $clog2(LOCKS)-1:0] pass_index,
    input  logic                                       pass_done,
    input  logic                                       pass_retry,
    output rvm_line_t                                  pass_line,
    output logic                                       pass_reading,
    output logic             [$clog2(CFG.l2_ways)-1:0] pass_way,
    output logic             [                    1:0] pass_sector,
    output logic                                       pass_allocate,
    output logic                                       pass_fix,
    output logic                                       pass_dirty,
    output logic                                       pass_poison,
    output rvm_sector_data_t                           pass_data,

    // new lock from the update stage
    input logic                                       alloc_valid,
    input logic                                       alloc_ready,
    input rvm_line_t                                  alloc_line,
    input logic             [$clog2(CFG.l2_sets)-1:0] alloc_set,
    input logic             [$clog2(CFG.l2_ways)-1:0] alloc_way,
    input logic             [                    1:0] alloc_sector,
    input logic                                       alloc_dirty,
    input logic                                       alloc_allocate,
    input logic                                       alloc_fix,
    input rvm_sector_data_t                           alloc_data,

    // result stage: merged read-modify-writes, correction reads and new corrections
    input logic                                       result_rmw,
    input logic                                       result_fix_read,
    input logic             [      $clog2(LOCKS)-1:0] result_index,
    input logic                                       result_single,
    input logic                                       result_double,
    input logic                                       result_poison,
    input rvm_sector_data_t                           result_merged,
    input rvm_sector_data_t                           result_read,
    input logic                                       correct_valid,
    input rvm_line_t                                  correct_line,
    input logic             [$clog2(CFG.l2_sets)-1:0] correct_set,
    input logic             [$clog2(CFG.l2_ways)-1:0] correct_way,
    input logic             [                    1:0] correct_sector,
    input logic                                       correct_poison,
    input logic                                       correct_fix,

    output logic released,
    output logic idle
);

  // the netlist is mapped at the default sets, ways and lock count, which the two-SM slice shares
  if (CFG.l2_sets != RVM_CFG_DEFAULT.l2_sets || CFG.l2_ways != RVM_CFG_DEFAULT.l2_ways || LOCKS != 8)
  begin : g_size_check
    $error("rvm_l2_lock: the netlist is mapped at the default parameters");
  end

  rvm_l2_lock_block u_block (
      .clk            (clk),
      .rst_n          (rst_n),
      .lookup_line    (lookup_line),
      .lookup_set     (lookup_set),
      .line_hit       (line_hit),
      .held_ways      (held_ways),
      .free_valid     (free_valid),
      .free_index     (free_index),
      .pick_valid     (pick_valid),
      .pick           (pick),
      .pick_set       (pick_set),
      .pick_take      (pick_take),
      .pass_valid     (pass_valid),
      .pass_index     (pass_index),
      .pass_done      (pass_done),
      .pass_retry     (pass_retry),
      .pass_line      (pass_line),
      .pass_reading   (pass_reading),
      .pass_way       (pass_way),
      .pass_sector    (pass_sector),
      .pass_allocate  (pass_allocate),
      .pass_fix       (pass_fix),
      .pass_dirty     (pass_dirty),
      .pass_poison    (pass_poison),
      .pass_data      (pass_data),
      .alloc_valid    (alloc_valid),
      .alloc_ready    (alloc_ready),
      .alloc_line     (alloc_line),
      .alloc_set      (alloc_set),
      .alloc_way      (alloc_way),
      .alloc_sector   (alloc_sector),
      .alloc_dirty    (alloc_dirty),
      .alloc_allocate (alloc_allocate),
      .alloc_fix      (alloc_fix),
      .alloc_data     (alloc_data),
      .result_rmw     (result_rmw),
      .result_fix_read(result_fix_read),
      .result_index   (result_index),
      .result_single  (result_single),
      .result_double  (result_double),
      .result_poison  (result_poison),
      .result_merged  (result_merged),
      .result_read    (result_read),
      .correct_valid  (correct_valid),
      .correct_line   (correct_line),
      .correct_set    (correct_set),
      .correct_way    (correct_way),
      .correct_sector (correct_sector),
      .correct_poison (correct_poison),
      .correct_fix    (correct_fix),
      .released       (released),
      .idle           (idle)
  );

endmodule
