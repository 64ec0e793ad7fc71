module rvm_l2_mshr
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [RVM_SLICE_W-1:0] slice_id,

    // lookup by the update stage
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

  localparam int unsigned Mshrs = CFG.l2_mshrs;
  localparam int unsigned Waiters = CFG.l2_waiters;
  localparam int unsigned IndexW = RVM_L2_MSHR_W;
  localparam int unsigned WaiterW = $clog2(Waiters);
  localparam int unsigned CountW = $clog2(Waiters + 1);
  localparam int unsigned SetW = $clog2(CFG.l2_sets);
  localparam int unsigned WayW = $clog2(CFG.l2_ways);
  localparam int unsigned WaiterRecW = RVM_SM_W + RVM_FLIT_ID_W + RVM_SECTORS;
  localparam int unsigned DrainCycles = 3;

  typedef enum logic [3:0] {
    RSP_IDLE,
    RSP_DRAIN,
    RSP_STAGE,
    RSP_LOAD,
    RSP_INSTALL,
    RSP_WALK,
    RSP_FETCH,
    RSP_CAPTURE,
    RSP_EMIT
  } responder_state_e;

  // entry state
  logic             [Mshrs-1:0]                     valid;
  logic             [Mshrs-1:0]                     installed;
  logic             [Mshrs-1:0]                     closed;
  logic             [Mshrs-1:0]                     owned;
  logic             [Mshrs-1:0]                     install;
  logic             [Mshrs-1:0]                     sys;
  rvm_line_t        [Mshrs-1:0]                     line;
  logic             [Mshrs-1:0][          SetW-1:0] set;
  logic             [Mshrs-1:0][          WayW-1:0] way;
  rvm_sector_mask_t [Mshrs-1:0]                     need;
  rvm_sector_mask_t [Mshrs-1:0]                     requested;
  rvm_sector_mask_t [Mshrs-1:0]                     arrived;
  rvm_sector_mask_t [Mshrs-1:0]                     failed;
  rvm_sector_mask_t [Mshrs-1:0]                     poison;
  logic             [Mshrs-1:0][RVM_LINE_BYTES-1:0] written;
  logic             [Mshrs-1:0][        CountW-1:0] waiters;
  rvm_sector_mask_t [Mshrs-1:0]                     readers;

  // lookup
  always_comb begin
    match        = 1'b0;
    match_index  = '0;
    free_valid   = 1'b0;
    free_index   = '0;
    way_reserved = '0;
    sys_pending  = 1'b0;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (valid[m] && !installed[m] && line[m] == lookup_line) begin
        match       = 1'b1;
        match_index = IndexW'(m);
      end
      if (!valid[m]) begin
        free_valid = 1'b1;
        free_index = IndexW'(m);
      end
    end
    for (int m = 0; m < Mshrs; m++) begin
      if (valid[m] && !installed[m] && install[m] && set[m] == lookup_set) begin
        way_reserved[way[m]] = 1'b1;
      end
      if (valid[m] && !installed[m] && install[m] && sys[m]) sys_pending = 1'b1;
    end
    match_open         = !closed[match_index] && !owned[match_index];
    match_install      = install[match_index];
    match_sys          = sys[match_index];
    match_waiters_full = waiters[match_index] == CountW'(Waiters);
    match_readers      = readers[match_index];
  end

  // responder
  responder_state_e                             rsp_state;
  logic             [               IndexW-1:0] rsp_index;
  logic             [$clog2(DrainCycles+1)-1:0] drain_count;
  logic             [               CountW-1:0] walk;
  rvm_sector_mask_t                             emit_left;
  logic             [             RVM_SM_W-1:0] emit_src;
  logic             [        RVM_FLIT_ID_W-1:0] emit_id;
  logic             [                      1:0] emit_sector;
  rvm_sector_data_t [          RVM_SECTORS-1:0] line_data;
  rvm_sector_mask_t                             bad_sectors;
  rvm_sector_mask_t                             staged_sectors;
  rvm_sector_mask_t                             staged_dirty;
  logic             [       RVM_LINE_BYTES-1:0] staged_failed_bytes;
  logic                                         rsp_ready_entry;
  logic             [               IndexW-1:0] rsp_pick;
  logic                                         stage_read;
  logic                                         install_issued;
  logic                                         walk_done;
  logic                                         emit_last;

  always_comb begin
    rsp_ready_entry = 1'b0;
    rsp_pick        = '0;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (valid[m] && !installed[m] && !owned[m]
          && ((need[m] | requested[m]) & ~arrived[m]) == '0) begin
        rsp_ready_entry = 1'b1;
        rsp_pick        = IndexW'(m);
      end
    end
  end

  // merge buffer, read-modify-write of one sector, and the fill buffer
  logic                               merge_reading;
  rvm_sector_data_t [RVM_SECTORS-1:0] merge_ram_read;
  rvm_sector_data_t [RVM_SECTORS-1:0] fill_ram_read;

  assign stage_read = rsp_state == RSP_STAGE && !merge_reading;

  // bytes forwarded from the write-back buffer fill every sector of a new entry
  rvm_l2_line_buffer #(
      .ENTRIES(Mshrs)
  ) u_merge (
      .clk          (clk),
      .rst_n        (rst_n),
      .merge_valid  (cmd_valid && cmd_write_valid),
      .merge_index  (cmd_index),
      .merge_sector (cmd_write_sector),
      .merge_mask   (cmd_write_mask),
      .merge_data   (cmd_write_data),
      .merge_reading(merge_reading),
      .line_valid   (forward_valid),
      .line_index   (forward_index),
      .line_data    (forward_data),
      .read_valid   (stage_read),
      .read_index   (rsp_index),
      .read_data    (merge_ram_read)
  );

  for (genvar s = 0; s < RVM_SECTORS; s++) begin : gen_fill
    rvm_sram_1r1w #(
        .DEPTH(Mshrs),
        .WIDTH(RVM_SECTOR_BITS)
    ) u_fill (
        .clk         (clk),
        .read_enable (stage_read),
        .read_addr   (rsp_index),
        .read_data   (fill_ram_read[s]),
        .write_enable(rd_rsp_valid && rd_rsp.sector == 2'(s)),
        .write_addr  (rd_rsp.mshr),
        .write_data  (rd_rsp.data)
    );
  end

  // waiter lists
  logic                      waiter_write;
  logic [IndexW+WaiterW-1:0] waiter_write_addr;
  logic [    WaiterRecW-1:0] waiter_write_data;
  logic [    WaiterRecW-1:0] waiter_read_data;
  logic                      waiter_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiter_write <= 1'b0;
    end else begin
      waiter_write <= cmd_valid && cmd_waiter_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_waiter_valid) begin
      waiter_write_addr <= {cmd_index, WaiterW'(cmd_alloc ? '0 : waiters[cmd_index])};
      waiter_write_data <= {cmd_waiter_src, cmd_waiter_id, cmd_waiter_sectors};
    end
  end

  assign waiter_read = rsp_state == RSP_FETCH;


  rvm_sram_1r1w #(
      .DEPTH(Mshrs * Waiters),
      .WIDTH(WaiterRecW)
  ) u_waiters (
      .clk         (clk),
      .read_enable (waiter_read),
      .read_addr   ({rsp_index, walk[WaiterW-1:0]}),
      .read_data   (waiter_read_data),
      .write_enable(waiter_write),
      .write_addr  (waiter_write_addr),
      .write_data  (waiter_write_data)
  );

  // read requests, one run of contiguous missing sectors at a time
  logic                          issue_found;
  logic             [IndexW-1:0] issue_index;
  rvm_sector_mask_t              issue_run;
  logic             [       1:0] issue_first;
  logic             [       1:0] issue_beats;
  logic                          issue_take;

  always_comb begin
    rvm_sector_mask_t pending;
    logic             running;
    issue_found = 1'b0;
    issue_index = '0;
    for (int m = Mshrs - 1; m >= 0; m--) begin
      if (valid[m] && (need[m] & ~requested[m]) != '0) begin
        issue_found = 1'b1;
        issue_index = IndexW'(m);
      end
    end
    pending     = need[issue_index] & ~requested[issue_index];
    issue_run   = '0;
    issue_first = '0;
    issue_beats = '0;
    running     = 1'b0;
    for (int s = RVM_SECTORS - 1; s >= 0; s--) begin
      if (pending[s]) issue_first = 2'(s);
    end
    for (int s = 0; s < RVM_SECTORS; s++) begin
      if (2'(s) == issue_first) running = 1'b1;
      if (running && !pending[s]) running = 1'b0;
      if (running) issue_run[s] = 1'b1;
    end
    for (int s = 0; s < RVM_SECTORS; s++) begin
      if (issue_run[s] && 2'(s) != issue_first) issue_beats = issue_beats + 1'b1;
    end
  end

  assign issue_take = issue_found && !issue_hold && (!rd_req_valid || rd_req_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_valid <= 1'b0;
      rd_req       <= '0;
    end else if (!rd_req_valid || rd_req_ready) begin
      rd_req_valid <= issue_found && !issue_hold;
      rd_req.mshr  <= issue_index;
      rd_req.line  <= line[issue_index];
      rd_req.first <= issue_first;
      rd_req.beats <= issue_beats;
    end
  end

  // entry updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid     <= '0;
      installed <= '0;
      closed    <= '0;
      owned     <= '0;
      install   <= '0;
      sys       <= '0;
      line      <= '0;
      set       <= '0;
      way       <= '0;
      need      <= '0;
      requested <= '0;
      arrived   <= '0;
      failed    <= '0;
      written   <= '0;
      poison    <= '0;
      waiters   <= '0;
      readers   <= '0;
    end else begin
      if (cmd_valid && cmd_alloc) begin
        valid[cmd_index]     <= 1'b1;
        installed[cmd_index] <= 1'b0;
        closed[cmd_index]    <= 1'b0;
        owned[cmd_index]     <= 1'b0;
        install[cmd_index]   <= cmd_install;
        sys[cmd_index]       <= cmd_sys;
        line[cmd_index]      <= cmd_line;
        set[cmd_index]       <= cmd_set;
        way[cmd_index]       <= cmd_way;
        requested[cmd_index] <= '0;
        arrived[cmd_index]   <= '0;
        failed[cmd_index]    <= '0;
        written[cmd_index]   <= cmd_forward ? cmd_forward_mask : '0;
        poison[cmd_index]    <= cmd_forward ? cmd_forward_poison : '0;
      end
      if (cmd_valid) begin
        need[cmd_index] <= (cmd_alloc ? '0 : need[cmd_index]) | cmd_need;
        waiters[cmd_index] <= (cmd_alloc ? '0 : waiters[cmd_index]) + CountW'(cmd_waiter_valid);
        readers[cmd_index] <= (cmd_alloc ? '0 : readers[cmd_index])
                            | (cmd_waiter_valid ? cmd_waiter_sectors : '0);
        if (cmd_write_valid) begin
          written[cmd_index][RVM_SECTOR_BYTES*cmd_write_sector+:RVM_SECTOR_BYTES] <=
              (cmd_alloc && !cmd_forward ? '0
                : (cmd_alloc ? cmd_forward_mask[RVM_SECTOR_BYTES*cmd_write_sector+:RVM_SECTOR_BYTES]
                             : written[cmd_index][RVM_SECTOR_BYTES*cmd_write_sector+:RVM_SECTOR_BYTES]))
              | cmd_write_mask;
        end
      end
      if (issue_take && issue_found) begin
        requested[issue_index] <= requested[issue_index] | issue_run;
      end
      if (rd_rsp_valid) begin
        arrived[rd_rsp.mshr][rd_rsp.sector] <= 1'b1;
        failed[rd_rsp.mshr][rd_rsp.sector]  <= rd_rsp.error || rd_rsp.poison;
      end
      if (close_sys) begin
        for (int m = 0; m < Mshrs; m++) begin
          if (valid[m] && !installed[m] && sys[m]) begin
            closed[m]  <= 1'b1;
            install[m] <= 1'b0;
          end
        end
      end
      // the responder owns an entry from its pick, which closes it to merging
      if (rsp_state == RSP_IDLE && rsp_ready_entry) owned[rsp_pick] <= 1'b1;
      if (rsp_state == RSP_DRAIN && drain_count == '0
          && ((need[rsp_index] | requested[rsp_index]) & ~arrived[rsp_index]) != '0) begin
        owned[rsp_index] <= 1'b0;
      end
      if ((rsp_state == RSP_INSTALL && (install_done || !install_enable))
          || (rsp_state == RSP_LOAD && !install[rsp_index])) begin
        installed[rsp_index] <= 1'b1;
      end
      if (rsp_state == RSP_WALK && walk_done) valid[rsp_index] <= 1'b0;
    end
  end

  // staged line, merged writes over the fill
  always_ff @(posedge clk) begin
    if (rsp_state == RSP_LOAD) begin
      for (int s = 0; s < RVM_SECTORS; s++) begin
        logic full;
        logic any;
        full = &written[rsp_index][RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES];
        any  = |written[rsp_index][RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES];
        for (int b = 0; b < RVM_SECTOR_BYTES; b++) begin
          line_data[s][8*b+:8] <= written[rsp_index][RVM_SECTOR_BYTES*s+b]
              ? merge_ram_read[s][8*b+:8] : fill_ram_read[s][8*b+:8];
        end
        bad_sectors[s] <= (failed[rsp_index][s] && !full) || poison[rsp_index][s];
        staged_sectors[s] <= (arrived[rsp_index][s] && !failed[rsp_index][s]) || full;
        staged_dirty[s] <= any && !sys[rsp_index]
            && ((arrived[rsp_index][s] && !failed[rsp_index][s]) || full);
        staged_failed_bytes[RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES] <=
            (failed[rsp_index][s] && !full)
            ? written[rsp_index][RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES] : '0;
      end
    end
  end

  // responder states
  assign walk_done = walk == waiters[rsp_index];
  assign emit_last = (emit_left & ~(RVM_SECTORS'(1) << emit_sector)) == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_state      <= RSP_IDLE;
      rsp_index      <= '0;
      drain_count    <= '0;
      walk           <= '0;
      emit_left      <= '0;
      emit_src       <= '0;
      emit_id        <= '0;
      install_issued <= 1'b0;
    end else begin
      unique case (rsp_state)
        RSP_IDLE: begin
          if (rsp_ready_entry) begin
            rsp_state   <= RSP_DRAIN;
            rsp_index   <= rsp_pick;
            drain_count <= ($clog2(DrainCycles + 1))'(DrainCycles);
          end
        end
        RSP_DRAIN: begin
          if (drain_count != '0) begin
            drain_count <= drain_count - 1'b1;
          end else if (((need[rsp_index] | requested[rsp_index]) & ~arrived[rsp_index]) != '0) begin
            rsp_state <= RSP_IDLE;
          end else begin
            rsp_state <= RSP_STAGE;
          end
        end
        RSP_STAGE: begin
          if (stage_read) rsp_state <= RSP_LOAD;
        end
        RSP_LOAD: begin
          walk           <= '0;
          install_issued <= 1'b0;
          rsp_state      <= install[rsp_index] ? RSP_INSTALL : RSP_WALK;
        end
        RSP_INSTALL: begin
          if (install_issue) install_issued <= 1'b1;
          if (install_done || !install_enable) begin
            rsp_state <= RSP_WALK;
          end else if (install_retry) begin
            install_issued <= 1'b0;
          end
        end
        RSP_WALK: begin
          rsp_state <= walk_done ? RSP_IDLE : RSP_FETCH;
        end
        RSP_FETCH: begin
          rsp_state <= RSP_CAPTURE;
        end
        RSP_CAPTURE: begin
          {emit_src, emit_id, emit_left} <= waiter_read_data;
          rsp_state <= RSP_EMIT;
        end
        RSP_EMIT: begin
          if (emit_left == '0 || (fill_ready && emit_last)) begin
            walk      <= walk + 1'b1;
            rsp_state <= RSP_WALK;
          end
          if (fill_ready) emit_left[emit_sector] <= 1'b0;
        end
        default: rsp_state <= RSP_IDLE;
      endcase
    end
  end

  // install pass request
  assign install_enable = install[rsp_index] && (staged_sectors != '0 || staged_failed_bytes != '0);
  assign install_valid = rsp_state == RSP_INSTALL && !install_issued && install_enable;
  assign install_line = line[rsp_index];
  assign install_set = set[rsp_index];
  assign install_way = way[rsp_index];
  assign install_sys = sys[rsp_index];
  assign install_sectors = staged_sectors;
  assign install_dirty = staged_dirty;
  assign install_poison = poison[rsp_index] & staged_sectors;
  assign install_failed_bytes = staged_failed_bytes;
  assign install_data = line_data;

  // fill flits
  always_comb begin
    emit_sector = '0;
    for (int s = RVM_SECTORS - 1; s >= 0; s--) begin
      if (emit_left[s]) emit_sector = 2'(s);
    end
  end

  assign fill_valid  = rsp_state == RSP_EMIT && emit_left != '0;
  assign fill_dst    = emit_src;
  assign fill_id     = emit_id;
  assign fill_sector = emit_sector;
  assign fill_status = bad_sectors[emit_sector] ? RVM_ERR_DATA : RVM_ERR_NONE;
  assign fill_data   = line_data[emit_sector];
  assign released    = rsp_state == RSP_WALK && walk_done;

  // read error records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err       <= '0;
    end else begin
      err_valid <= rd_rsp_valid && (rd_rsp.error || rd_rsp.poison);
      err       <= '0;
      if (rd_rsp_valid) begin
        err.event_type <= rd_rsp.error ? RVM_EV_AXI_READ : RVM_EV_POISON_READ;
        err.unit       <= RVM_UNIT_SLICE;
        err.index      <= slice_id;
        err.addr       <= {line[rd_rsp.mshr], rd_rsp.sector, 5'b0};
        err.syndrome   <= rd_rsp.error ? 8'(rd_rsp.resp) : 8'd0;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_rsp_valid |-> valid[rd_rsp.mshr] && requested[rd_rsp.mshr][rd_rsp.sector]
                       && !arrived[rd_rsp.mshr][rd_rsp.sector])
  else $error("rvm_l2_mshr: fill beat for a sector that was not requested");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_alloc |-> !valid[cmd_index])
  else $error("rvm_l2_mshr: entry allocated twice");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_alloc |-> valid[cmd_index])
  else $error("rvm_l2_mshr: merge into a free entry");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_waiter_valid && !cmd_alloc
                   |-> waiters[cmd_index] < CountW'(Waiters));
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid && !fill_ready |=> fill_valid && $stable(
      fill_sector
  ));
`endif

endmodule
