module rvm_l2_tag
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t    CFG     = RVM_CFG_DEFAULT,
    parameter int unsigned ENTRY_W = 39
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // read, issued by the arbiter
    input logic                           read_valid,
    input logic [$clog2(CFG.l2_sets)-1:0] read_set,

    // entries of the set read the cycle before as they are stored, with the last updates forwarded
    output logic [CFG.l2_ways-1:0][ENTRY_W-1:0] entry,
    output logic [CFG.l2_ways-1:0]              single_error,
    output logic [CFG.l2_ways-1:0]              double_error,
    output logic [CFG.l2_ways-1:0][        7:0] syndrome,
    output logic [CFG.l2_ways-2:0]              lru,

    // update stage
    input logic                                        write_valid,
    input logic [$clog2(CFG.l2_sets)-1:0]              write_set,
    input logic [        CFG.l2_ways-1:0][ENTRY_W-1:0] write_entry,
    output logic [       CFG.l2_ways-1:0][ENTRY_W-1:0] write_entry_late,
    input logic                                        lru_write_valid,
    input logic [        CFG.l2_ways-2:0]              lru_write
);

  localparam int unsigned Ways = CFG.l2_ways;
  localparam int unsigned Sets = CFG.l2_sets;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned CheckW = $clog2(ENTRY_W + 1 + $clog2(ENTRY_W + 1)) + 1;
  localparam int unsigned CodeW = ENTRY_W + CheckW;

  logic [      SetW-1:0]              sweep_set;
  logic                               sweeping;
  logic [      SetW-1:0]              stage_set;
  logic                               forward_valid;
  logic [      SetW-1:0]              forward_set;
  logic [      Ways-1:0][ENTRY_W-1:0] forward_entry;
  logic                               older_valid;
  logic                               forward_hit;
  logic                               older_hit;
  logic [      SetW-1:0]              older_set;
  logic [      Ways-1:0][ENTRY_W-1:0] older_entry;
  logic [Ways*CodeW-1:0]              ram_read;
  logic [Ways*CodeW-1:0]              ram_write;
  logic                               ram_write_enable;
  logic [      SetW-1:0]              ram_write_set;
  logic [      Ways-1:0][ENTRY_W-1:0] decoded;
  logic [      Ways-1:0][ENTRY_W-1:0] fixed;
  logic                               read_error;
  logic                               repair_valid;
  logic [      SetW-1:0]              repair_set;
  logic [      Ways-1:0][ENTRY_W-1:0] repair_entry;
  logic                               repair_hit;
  logic                               repair_load;
  logic                               repair_clean;
  logic                               lru_pending_valid;
  logic [      SetW-1:0]              lru_pending_set;
  logic [      Ways-2:0]              lru_pending;
  logic                               lru_forward_hit;
  logic [      Ways-1:0]              way_single;
  logic [      Ways-1:0]              way_double;
  logic [      Ways-1:0][ CheckW-1:0] way_syndrome;
  logic [      Sets-1:0][   Ways-2:0] lru_bits;
  logic [      Ways-1:0][ENTRY_W-1:0] seen_entry;
  logic                               seen_error;
  logic                               forward_changed;

  // reset sweep
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_set <= '0;
      sweeping  <= 1'b1;
    end else if (sweeping) begin
      sweep_set <= sweep_set + 1'b1;
      if (sweep_set == SetW'(Sets - 1)) sweeping <= 1'b0;
    end
  end

  assign init_done = !sweeping;

  // ram, the all-zero codeword is an invalid entry. an update is encoded and written in the cycle
  // after the update stage, so the check bits are not on the update stage path. Only a set whose
  // entries changed, or whose read found an error, is written. The compare is made in that cycle
  // against the entries the update stage was given, which keeps it off the update stage path.
  for (genvar w = 0; w < Ways; w++) begin : gen_encode
    logic [CheckW-1:0] check;

    rvm_secded_enc #(
        .DATA_W(ENTRY_W)
    ) u_enc (
        .data (forward_entry[w]),
        .check(check)
    );

    assign ram_write[CodeW*w+:CodeW] = sweeping ? '0 : {check, forward_entry[w]};
  end

  assign forward_changed  = forward_entry != seen_entry || seen_error;
  assign write_entry_late = forward_entry;
  assign ram_write_enable = sweeping || (forward_valid && forward_changed);
  assign ram_write_set    = sweeping ? sweep_set : forward_set;

  rvm_sram_1r1w #(
      .DEPTH(Sets),
      .WIDTH(Ways * CodeW)
  ) u_ram (
      .clk         (clk),
      .read_enable (read_valid),
      .read_addr   (read_set),
      .read_data   (ram_read),
      .write_enable(ram_write_enable),
      .write_addr  (ram_write_set),
      .write_data  (ram_write)
  );

  // check
  for (genvar w = 0; w < Ways; w++) begin : gen_decode
    rvm_secded_dec #(
        .DATA_W(ENTRY_W)
    ) u_dec (
        .data        (ram_read[CodeW*w+:ENTRY_W]),
        .check       (ram_read[CodeW*w+ENTRY_W+:CheckW]),
        .corrected   (decoded[w]),
        .syndrome    (way_syndrome[w]),
        .single_error(way_single[w]),
        .double_error(way_double[w])
    );
  end

  // a failing way is written back corrected, or invalid after a double-bit error
  always_comb begin
    for (int w = 0; w < Ways; w++) fixed[w] = way_double[w] ? '0 : decoded[w];
  end

  // a read misses the update being written in its own cycle and the one written in the next, so
  // both are forwarded, the younger first. the set compares are made in the cycle of the read, so
  // every pass is forwarded, whether its set is written or not
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_set     <= '0;
      forward_valid <= 1'b0;
      forward_set   <= '0;
      older_valid   <= 1'b0;
      older_set     <= '0;
      forward_hit   <= 1'b0;
      older_hit     <= 1'b0;
    end else begin
      if (read_valid) stage_set <= read_set;
      forward_valid <= write_valid;
      forward_set   <= write_set;
      older_valid   <= forward_valid;
      older_set     <= forward_set;
      forward_hit   <= write_valid && write_set == read_set;
      older_hit     <= forward_valid && forward_set == read_set;
    end
  end

  // A pass that read an error changes nothing, and its write carries the corrected set instead. The
  // pass right behind on the set takes it through the forward, and the repair copy below serves
  // later reads of the set, so a stuck bit is not read again.
  always_ff @(posedge clk) begin
    if (write_valid) forward_entry <= read_error ? fixed : write_entry;
    if (write_valid) seen_entry <= entry;
    if (forward_valid) older_entry <= forward_entry;
  end

  // Repair copy of the last set that was written back after an error, kept up to date by every
  // later write of the set. It is dropped when its set reads clean from the ram again, so that only
  // a lasting fault keeps it and a new fault in the set is found at the next read.
  assign repair_load  = forward_valid && seen_error && !(repair_valid && repair_set == forward_set);
  assign repair_clean = repair_hit && (way_single | way_double) == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_valid <= 1'b0;
      repair_set   <= '0;
      repair_hit   <= 1'b0;
    end else begin
      if (repair_load) begin
        repair_valid <= 1'b1;
        repair_set   <= forward_set;
      end else if (repair_clean) begin
        repair_valid <= 1'b0;
      end
      // a hit is not taken across a load or a drop, because the copy then changes
      repair_hit <= read_valid && repair_valid && repair_set == read_set && !repair_load
                  && !repair_clean;
    end
  end

  always_ff @(posedge clk) begin
    if (repair_load || (forward_valid && repair_valid && repair_set == forward_set)) begin
      repair_entry <= forward_entry;
    end
  end

  assign read_error = (single_error | double_error) != '0;

  // a corrected or dropped entry is written back even when the pass changes nothing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_error <= 1'b0;
    else if (write_valid) seen_error <= read_error;
  end

  always_comb begin
    if (forward_hit) begin
      entry        = forward_entry;
      single_error = '0;
      double_error = '0;
    end else if (older_hit) begin
      entry        = older_entry;
      single_error = '0;
      double_error = '0;
    end else if (repair_hit) begin
      entry        = repair_entry;
      single_error = '0;
      double_error = '0;
    end else begin
      for (int w = 0; w < Ways; w++) entry[w] = ram_read[CodeW*w+:ENTRY_W];
      single_error = way_single;
      double_error = way_double;
    end
    for (int w = 0; w < Ways; w++) syndrome[w] = 8'(way_syndrome[w]);
  end

  // Pseudo-lru in flops. The tree of the update stage is held in a register and written one cycle
  // later, so the decision reaches 15 flops and not every set. The pass right behind on the set
  // takes the register, which holds the tree read when the pass wrote none.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lru_pending_valid <= 1'b0;
      lru_forward_hit   <= 1'b0;
    end else begin
      lru_pending_valid <= lru_write_valid;
      lru_forward_hit   <= write_valid && write_set == read_set;
    end
  end

  always_ff @(posedge clk) begin
    lru_pending_set <= write_set;
    lru_pending     <= lru_write_valid ? lru_write : lru;
  end

  assign lru = lru_forward_hit ? lru_pending : lru_bits[stage_set];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lru_bits <= '0;
    end else if (lru_pending_valid) begin
      lru_bits[lru_pending_set] <= lru_pending;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) sweeping |-> !forward_valid && !read_valid)
  else $error("rvm_l2_tag: access during the reset sweep");
  assert property (@(posedge clk) disable iff (!rst_n) !sweeping |=> !sweeping);
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      read_valid
  ) |-> forward_hit == (forward_valid && forward_set == stage_set) &&
      older_hit == (older_valid && older_set == stage_set))
  else $error("rvm_l2_tag: forward select made at the read disagrees with the stage set");

  // the tree seen by a pass equals a copy written at once, whatever the pending write
  logic [Sets-1:0][Ways-2:0] lru_model;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lru_model <= '0;
    else if (lru_write_valid) lru_model[write_set] <= lru_write;
  end

  assert property (@(posedge clk) disable iff (!rst_n) $past(read_valid) |-> lru == lru_model[stage_set])
  else $error("rvm_l2_tag: tree read past its pending write");
  assert property (@(posedge clk) disable iff (!rst_n)
      lru_pending_valid && lru_forward_hit && lru_pending_set == stage_set |-> lru == lru_pending)
  else $error("rvm_l2_tag: pending tree not forwarded to the pass behind on its set");

  // the repair copy and a write-back of corrected entries are never read with an error flag
  assert property (@(posedge clk) disable iff (!rst_n)
      forward_hit || older_hit || repair_hit |-> !read_error)
  else $error("rvm_l2_tag: forwarded entries carry an error flag");
`endif

endmodule
