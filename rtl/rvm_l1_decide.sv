module rvm_l1_decide
  import rvm_pkg::*;
  import rvm_l1_pipe_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT,
    localparam type pass_t = rvm_l1_pipe_types#(CFG)::pass_t,
    localparam type plan_t = rvm_l1_pipe_types#(CFG)::plan_t,
    localparam int unsigned IndexW = $clog2(CFG.l1_mshrs),
    localparam int unsigned RowW = $clog2(CFG.l1_ways * CFG.l1_sets),
    localparam int unsigned Ways = CFG.l1_ways,
    localparam int unsigned WayW = $clog2(CFG.l1_ways),
    localparam int unsigned SetW = $clog2(CFG.l1_sets)
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] carve_ways,

    // pass in H, and the bank plan of a shared pass
    input logic                                  h_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the pass comes whole, and the pipeline reads the rest
    input pass_t                                 h_pass,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                  shared_store,
    input logic  [CFG.l1_banks-1:0]              shared_enable,
    input logic  [CFG.l1_banks-1:0][RowW-1:0]    shared_row,
    input logic  [CFG.l1_banks-1:0][    31:0]    shared_write_data,
    input logic  [CFG.l1_banks-1:0][     3:0]    shared_byte_enable,

    // tag compare registered in C, and the state of the set
    input logic [Ways-1:0]                  way_tag_equal,
    input logic [Ways-1:0]                  way_tag_error,
    input logic [Ways-1:0][RVM_SECTORS-1:0] way_valid,
    input logic [WayW-1:0]                  victim,

    // tag, valid and replacement changes
    output logic                             tag_write,
    output logic [WayW-1:0]                  tag_write_way,
    output logic                             valid_write,
    output logic [Ways-1:0][RVM_SECTORS-1:0] new_valid,
    output logic                             touch,
    output logic [WayW-1:0]                  touch_way,
    output logic                             touch_last,

    // outcome toward D
    output logic                         cacheable,
    output logic                         hit,
    output logic              [Ways-1:0] tag_bad,
    output rvm_sector_mask_t             fill_failed,
    output rvm_l1_bank_pass_t            h_out,
    output plan_t                        h_plan,

    // miss handling
    output rvm_line_t                            mshr_lookup_line,
    input  logic                                 mshr_open_valid,
    input  logic             [       IndexW-1:0] mshr_open_index,
    input  logic                                 mshr_open_full,
    input  rvm_sector_mask_t                     mshr_open_sectors,
    input  logic             [       IndexW-1:0] mshr_free_index,
    output logic                                 mshr_alloc,
    output rvm_sector_mask_t                     mshr_alloc_sectors,
    output logic                                 mshr_alloc_closed,
    output logic                                 mshr_alloc_stream,
    output logic                                 mshr_merge,
    output rvm_sector_mask_t                     mshr_merge_sectors,
    output logic             [    RVM_PRT_W-1:0] mshr_waiter_prt,
    output rvm_lane_mask_t                       mshr_waiter_lanes,
    output rvm_sector_mask_t                     mshr_waiter_sectors,
    output logic                                 mshr_close_line,
    output logic                                 mshr_seal_open,
    output logic                                 mshr_release,
    output logic             [       IndexW-1:0] mshr_release_index,
    output logic             [       IndexW-1:0] mshr_query_index,
    input  logic                                 mshr_query_closed,
    input  logic                                 mshr_query_stream,
    input  rvm_sector_mask_t                     mshr_query_sectors,
    input  rvm_sector_mask_t                     mshr_query_failed,
    input  logic             [RVM_LINE_BITS-1:0] mshr_read_line,
    input  logic             [    RVM_PRT_W-1:0] mshr_read_prt,
    input  rvm_lane_mask_t                       mshr_read_lanes,
    input  rvm_sector_mask_t                     mshr_read_sectors,

    // request flit, whose other fields are the pass's own
    output logic                                 send_valid,
    output rvm_req_kind_e                        send_kind,
    output logic             [RVM_FLIT_ID_W-1:0] send_id,
    output rvm_sector_mask_t                     send_sectors,
    output logic                                 send_wide
);

  localparam int unsigned Banks = CFG.l1_banks;
  localparam int unsigned WordsPerSector = Banks / RVM_SECTORS;

  logic                        h_tags;
  logic             [SetW-1:0] h_set;
  logic             [Ways-1:0] usable;
  logic             [Ways-1:0] present;
  logic             [Ways-1:0] bad;
  logic             [Ways-1:0] match;
  logic                        matched;
  logic             [WayW-1:0] match_way;
  rvm_sector_mask_t            match_valid;
  rvm_sector_mask_t            resident;
  rvm_sector_mask_t            extend;
  logic                        install;
  logic             [WayW-1:0] install_way;
  logic    [RVM_LINE_BITS-1:0] line_data;
  plan_t                       shared_plan;

  // match
  assign h_tags = h_pass.kind != PASS_SHARED;
  assign valid_write = h_valid && h_tags && new_valid != way_valid;
  assign h_set = h_pass.req.line[SetW-1:0];

  for (genvar way = 0; way < Ways; way++) begin : g_way
    assign usable[way] = 3'(way) < carve_ways;
    assign present[way] = usable[way] && way_valid[way] != '0;
    assign bad[way] = present[way] && way_tag_error[way];
    assign match[way] = present[way] && !way_tag_error[way] && way_tag_equal[way];
  end

  always_comb begin
    match_way = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (match[way]) match_way = WayW'(way);
    end
  end

  assign tag_bad = h_valid && h_tags ? bad : '0;
  assign matched = match != '0;
  assign match_valid = matched ? way_valid[match_way] : '0;
  assign cacheable = carve_ways != '0 && h_pass.req.scope == RVM_SCOPE_WG
      && h_pass.req.policy != RVM_POL_UNCACHED;
  assign hit = h_valid && h_pass.kind == PASS_LOAD && cacheable && !h_pass.retry && matched
      && (match_valid & h_pass.req.sectors) == h_pass.req.sectors;
  assign resident = match_valid & h_pass.req.sectors;
  assign extend = h_pass.req.sectors & ~mshr_open_sectors;

  // fill install
  assign install = h_valid && h_pass.kind == PASS_FILL && h_pass.first && !mshr_query_closed
      && mshr_query_failed == '0;
  assign install_way = matched ? match_way : victim;
  assign fill_failed = h_pass.kind == PASS_FILL ? mshr_read_sectors & mshr_query_failed : '0;
  assign mshr_query_index = h_pass.mshr;

  always_comb begin
    new_valid = way_valid;
    for (int way = 0; way < Ways; way++) begin
      if (bad[way]) new_valid[way] = '0;
    end
    case (h_pass.kind)
      PASS_LOAD: if (h_pass.retry && matched) new_valid[match_way] = '0;
      PASS_ATOMIC: if (matched) new_valid[match_way] = match_valid & ~h_pass.req.sectors;
      PASS_FILL: if (install) new_valid[install_way] = match_valid | mshr_query_sectors;
      default: ;
    endcase
  end

  assign tag_write = install && !matched;
  assign tag_write_way = install_way;
  assign touch = install || (hit && h_pass.req.policy == RVM_POL_NORMAL);
  assign touch_way = install ? install_way : match_way;
  assign touch_last = install && mshr_query_stream;

  // miss handling
  always_comb begin
    mshr_alloc = 1'b0;
    mshr_alloc_closed = !cacheable || h_pass.retry;
    mshr_alloc_stream = h_pass.req.policy == RVM_POL_STREAM;
    mshr_alloc_sectors = h_pass.req.sectors;
    mshr_merge = 1'b0;
    mshr_merge_sectors = extend;
    mshr_close_line = 1'b0;
    mshr_seal_open = 1'b0;
    mshr_release = 1'b0;
    send_valid = 1'b0;
    send_kind = RVM_REQ_READ;
    send_id = RVM_FLIT_ID_W'(mshr_free_index);
    send_sectors = h_pass.req.sectors;
    if (h_valid) begin
      case (h_pass.kind)
        PASS_LOAD: begin
          if (!hit) begin
            if (cacheable && !h_pass.retry && mshr_open_valid && !mshr_open_full) begin
              mshr_merge = 1'b1;
              send_valid = extend != '0;
              send_id = RVM_FLIT_ID_W'(mshr_open_index);
              send_sectors = extend;
            end else begin
              mshr_seal_open = cacheable && !h_pass.retry && mshr_open_valid;
              mshr_alloc = 1'b1;
              send_valid = 1'b1;
            end
          end
        end
        PASS_STORE, PASS_ATOMIC: begin
          mshr_close_line = 1'b1;
          send_valid = 1'b1;
          send_kind = h_pass.kind == PASS_STORE ? RVM_REQ_WRITE : RVM_REQ_ATOMIC;
        end
        PASS_FILL: mshr_release = h_pass.last;
        default:   ;
      endcase
    end
  end

  assign send_wide = h_pass.req.size == RVM_SIZE_8;

  assign mshr_lookup_line = h_pass.req.line;
  assign mshr_release_index = h_pass.mshr;
  assign mshr_waiter_prt = h_pass.req.prt;
  assign mshr_waiter_lanes = h_pass.req.lanes;
  assign mshr_waiter_sectors = h_pass.req.sectors;

  // pass and bank plan for D
  always_comb begin
    h_out.kind = h_pass.kind;
    h_out.rmw = h_pass.rmw;
    h_out.last = h_pass.last;
    h_out.req.prt = h_pass.req.prt;
    h_out.req.warp = h_pass.req.warp;
    h_out.req.scope = h_pass.req.scope;
    h_out.req.policy = h_pass.req.policy;
    h_out.req.sys_shared = h_pass.req.sys_shared;
    h_out.req.lanes = h_pass.req.lanes;
    h_out.req.line = h_pass.req.line;
    h_out.req.sectors = h_pass.req.sectors;
    line_data = h_pass.req.data[RVM_LINE_BITS-1:0];
    if (h_pass.kind == PASS_FILL) begin
      h_out.req.prt = mshr_read_prt;
      h_out.req.lanes = mshr_read_lanes;
      h_out.req.sectors = mshr_read_sectors;
      line_data = mshr_read_line;
    end
  end

  always_comb begin
    shared_plan.enable = shared_enable;
    shared_plan.write = shared_store && !h_pass.rmw ? shared_enable : '0;
    shared_plan.row = shared_row;
    shared_plan.data = shared_write_data;
    shared_plan.byte_enable = shared_byte_enable;
  end

  always_comb begin
    h_plan = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      h_plan.row[bank] = {(hit || h_pass.kind == PASS_STORE) ? match_way : install_way, h_set};
      h_plan.data[bank] = line_data[32*bank+:32];
      h_plan.byte_enable[bank] = 4'hf;
    end
    if (h_valid) begin
      case (h_pass.kind)
        PASS_LOAD: h_plan.enable = hit ? '1 : '0;
        PASS_STORE: begin
          for (int bank = 0; bank < Banks; bank++) begin
            h_plan.byte_enable[bank] = h_pass.req.byte_mask[4*bank+:4];
            h_plan.enable[bank] = resident[bank/WordsPerSector] && h_pass.req.byte_mask[4*bank+:4] != '0;
            h_plan.write[bank] = h_plan.enable[bank] && !h_pass.rmw;
          end
        end
        PASS_FILL: begin
          for (int bank = 0; bank < Banks; bank++) begin
            h_plan.enable[bank] = install && mshr_query_sectors[bank/WordsPerSector];
            h_plan.write[bank]  = h_plan.enable[bank];
          end
        end
        PASS_SHARED: h_plan = shared_plan;
        default: ;
      endcase
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) h_valid && h_tags |-> $onehot0(match))
  else $error("rvm_l1_decide: line resident in two ways");
`endif

endmodule
