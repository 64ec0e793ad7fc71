module rvm_l1_tags
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT,
    localparam int unsigned Ways = CFG.l1_ways,
    localparam int unsigned WayW = $clog2(CFG.l1_ways),
    localparam int unsigned SetW = $clog2(CFG.l1_sets),
    localparam int unsigned TagW = RVM_LINE_W - SetW
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] carve_ways,
    input logic       invalidate,

    // tag read in T
    input logic            read_valid,
    input logic [SetW-1:0] read_set,

    // tag compare in C, registered for H
    input  logic                 compare_valid,
    input  rvm_line_t            compare_line,
    output logic      [Ways-1:0] tag_equal,
    output logic      [Ways-1:0] tag_error,

    // state of the set in H
    input  logic [SetW-1:0]                  set,
    output logic [Ways-1:0][RVM_SECTORS-1:0] valid,
    output logic [WayW-1:0]                  victim,

    // changes decided in H
    input logic                             tag_write,
    input logic [WayW-1:0]                  tag_write_way,
    input logic [TagW-1:0]                  tag_write_tag,
    input logic                             valid_write,
    input logic [Ways-1:0][RVM_SECTORS-1:0] valid_write_data,
    input logic                             touch,
    input logic [WayW-1:0]                  touch_way,
    input logic                             touch_last
);

  localparam int unsigned Sets = CFG.l1_sets;
  localparam int unsigned EntryW = TagW + 1;
  localparam int unsigned RowW = Ways * EntryW;
  localparam int unsigned TreeW = Ways - 1;

  logic [ Sets-1:0][       Ways-1:0][RVM_SECTORS-1:0] valid_bits;
  logic [ Sets-1:0][      TreeW-1:0]                  tree;
  logic [ RowW-1:0]                                   ram_row;
  logic [ SetW-1:0]                                   compare_set;
  logic [ TagW-1:0]                                   compare_tag;
  logic [ RowW-1:0]                                   compare_row;
  logic [ RowW-1:0]                                   row;
  logic [ RowW-1:0]                                   new_row;
  logic                                               forward_valid;
  logic [ SetW-1:0]                                   forward_set;
  logic [ RowW-1:0]                                   forward_row;
  logic [ Ways-1:0]                                   usable;
  logic [ Ways-1:0]                                   empty;
  logic [TreeW-1:0]                                   bits;
  logic [ WayW-1:0]                                   tree_way;
  logic [      2:0]                                   carve_last;
  logic                                               clear;
  logic [ Ways-1:0][RVM_SECTORS-1:0]                  set_valid;

  // tag ram, all ways in one row
  rvm_sram_1r1w #(
      .DEPTH(Sets),
      .WIDTH(RowW)
  ) u_ram (
      .clk         (clk),
      .read_enable (read_valid),
      .read_addr   (read_set),
      .read_data   (ram_row),
      .write_enable(tag_write),
      .write_addr  (set),
      .write_data  (new_row)
  );

  // c: the pass in C read the ram in T, while the pass then in H wrote it, and the pass now in H
  // writes it in this cycle. Both writes are forwarded whole, the newer first, because a write
  // carries every way of the row.
  assign compare_set = compare_line[SetW-1:0];
  assign compare_tag = compare_line[RVM_LINE_W-1:SetW];

  always_comb begin
    compare_row = ram_row;
    if (forward_valid && forward_set == compare_set) compare_row = forward_row;
    if (tag_write && set == compare_set) compare_row = new_row;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row <= '0;
      tag_equal <= '0;
      tag_error <= '0;
    end else if (compare_valid) begin
      row <= compare_row;
      for (int way = 0; way < Ways; way++) begin
        tag_equal[way] <= compare_row[way*EntryW+:TagW] == compare_tag;
        tag_error[way] <= ^compare_row[way*EntryW+:EntryW];
      end
    end
  end

  // h: row of the set as compared, rewritten in the way that an install takes
  always_comb begin
    new_row = row;
    new_row[tag_write_way*EntryW+:EntryW] = {^tag_write_tag, tag_write_tag};
  end

  // c: the valid bits of the set are registered for H as they will be after this cycle, so the
  // flash clear and the write of the pass now in H are applied to the bits read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_valid <= '0;
    end else if (compare_valid) begin
      if (clear) set_valid <= '0;
      else if (valid_write && set == compare_set) set_valid <= valid_write_data;
      else set_valid <= valid_bits[compare_set];
    end
  end

  for (genvar way = 0; way < Ways; way++) begin : g_way
    assign valid[way]  = set_valid[way];
    assign usable[way] = 3'(way) < carve_ways;
    assign empty[way]  = usable[way] && set_valid[way] == '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_valid <= 1'b0;
      forward_set   <= '0;
      forward_row   <= '0;
    end else begin
      forward_valid <= tag_write;
      if (tag_write) begin
        forward_set <= set;
        forward_row <= new_row;
      end
    end
  end

  // victim: an empty usable way, else the tree choice folded into the usable ways
  assign bits = tree[set];

  always_comb begin
    tree_way = bits[0] ? {1'b1, bits[2]} : {1'b0, bits[1]};
    if (carve_ways <= 3'd2) tree_way[1] = 1'b0;
    if (carve_ways <= 3'd1) tree_way[0] = 1'b0;
    if (carve_ways == 3'd3 && tree_way == 2'd3) tree_way = 2'd2;
    victim = tree_way;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (empty[way]) victim = WayW'(way);
    end
  end

  // sector valid bits, also cleared when the carve-out moves so no shared row ever hits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carve_last <= '0;
    end else begin
      carve_last <= carve_ways;
    end
  end

  assign clear = invalidate || carve_ways != carve_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_bits <= '0;
    end else if (clear) begin
      valid_bits <= '0;
    end else if (valid_write) begin
      valid_bits[set] <= valid_write_data;
    end
  end

  // tree pseudo-lru, a bit points at the half holding the next victim
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree <= '0;
    end else if (touch) begin
      tree[set][0] <= touch_last ? touch_way[1] : !touch_way[1];
      if (!touch_way[1]) begin
        tree[set][1] <= touch_last ? touch_way[0] : !touch_way[0];
      end else begin
        tree[set][2] <= touch_last ? touch_way[0] : !touch_way[0];
      end
    end
  end

`ifndef SYNTHESIS
  if (Ways != 4) begin : g_ways_check
    $error("rvm_l1_tags: the replacement tree is built for four ways");
  end
  // the bits registered in C must be those the pass would read in H
  logic compared;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) compared <= 1'b0;
    else compared <= compare_valid;
  end
  assert property (@(posedge clk) disable iff (!rst_n) compared |-> valid == valid_bits[set])
  else $error("rvm_l1_tags: valid bits in H differ from those of the set");

  assert property (@(posedge clk) disable iff (!rst_n) tag_write |-> usable[tag_write_way])
  else $error("rvm_l1_tags: tag written into a shared-memory way");
  for (genvar way = 0; way < Ways; way++) begin : g_valid_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     valid_write && !usable[way] |-> valid_write_data[way] == '0)
    else $error("rvm_l1_tags: sector made valid in a shared-memory way");
  end
`endif

endmodule
