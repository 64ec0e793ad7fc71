module rvm_l2_tb;
  import rvm_pkg::*;
  import rvm_l2_tb_pkg::*;

  localparam rvm_cfg_t CFG = RVM_CFG_DEFAULT;
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned Sets = CFG.l2_sets;
  localparam int unsigned SliceBits = $clog2(CFG.num_slices);

  logic             clk;
  logic             rst_n;
  logic             init_done;
  logic             req_valid;
  rvm_req_flit_t    req;
  logic             req_credit;
  logic             rsp_valid;
  rvm_rsp_flit_t    rsp;
  logic             rsp_credit;
  logic             rd_req_valid;
  logic             rd_req_ready;
  rvm_mem_rd_req_t  rd_req;
  logic             rd_rsp_valid;
  rvm_mem_rd_rsp_t  rd_rsp;
  logic             wr_req_valid;
  logic             wr_req_ready;
  rvm_mem_wr_req_t  wr_req;
  logic             wr_data_valid;
  logic             wr_data_ready;
  rvm_mem_wr_data_t wr_data;
  logic             wr_rsp_valid;
  rvm_mem_wr_rsp_t  wr_rsp;
  logic             err_valid;
  logic             err_ready;
  rvm_err_rec_t     err;
  rvm_err_drop_t    err_dropped;
  logic             sweep_start;
  rvm_sweep_cmd_t   sweep_cmd;
  logic             sweep_busy;
  rvm_l2_events_t   events;
  logic             [15:0] scrub_interval;

  rvm_l2_slice #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .slice_id     (4'd0),
      .init_done    (init_done),
      .req_valid    (req_valid),
      .req          (req),
      .req_credit   (req_credit),
      .rsp_valid    (rsp_valid),
      .rsp          (rsp),
      .rsp_credit   (rsp_credit),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req       (rd_req),
      .rd_rsp_valid (rd_rsp_valid),
      .rd_rsp       (rd_rsp),
      .wr_req_valid (wr_req_valid),
      .wr_req_ready (wr_req_ready),
      .wr_req       (wr_req),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data      (wr_data),
      .wr_rsp_valid (wr_rsp_valid),
      .wr_rsp       (wr_rsp),
      .err_valid    (err_valid),
      .err_ready    (err_ready),
      .err          (err),
      .err_dropped  (err_dropped),
      .sweep_start  (sweep_start),
      .sweep_cmd    (sweep_cmd),
      .sweep_busy   (sweep_busy),
      .scrub_interval(scrub_interval),
      .events       (events)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  rvm_l2_ref     reference;
  int unsigned   cycle;
  int unsigned   errors;
  int unsigned   checks;
  int unsigned   credits;
  rvm_l2_pending reads            [        64];
  rvm_l2_pending writes           [        48];
  int unsigned   line_reads       [rvm_line_t];
  int unsigned   line_writes      [rvm_line_t];
  rvm_line_t     pool             [         $];
  int unsigned   read_latency;
  int unsigned   write_error_rate;

  // memory model: random latency, beats of different reads interleave
  line_image_t   memory           [rvm_line_t];
  typedef struct {
    int unsigned      due;
    logic [4:0]       mshr;
    rvm_line_t        line;
    logic [1:0]       sector;
    rvm_sector_data_t data;
  } beat_t;
  beat_t                  beats         [         $];
  logic        [3:0][1:0] read_fault    [rvm_line_t];
  int unsigned            write_faults  [rvm_line_t];
  int unsigned            sysinv_pending[        16];
  // written bytes reach memory with their write response, as seen from a later read
  typedef struct {
    int unsigned  due;
    logic [3:0]   entry;
    logic         error;
    rvm_line_t    line;
    line_image_t  data;
    logic [127:0] strobe;
  } bresp_t;
  line_image_t             burst_data;
  logic            [127:0] burst_strobe;
  int unsigned             write_latency;
  bresp_t                  bresps         [         $];
  bit                      bresp_hold;
  logic                    bresp_release;
  rvm_mem_wr_req_t         write_burst    [         $];
  logic            [  1:0] write_beat;
  bit                      write_line_busy[rvm_line_t];
  int unsigned             write_responses[rvm_line_t];

  function automatic line_image_t memory_line(input rvm_line_t line);
    if (!memory.exists(line)) memory[line] = initial_line(line);
    return memory[line];
  endfunction

`include "rvm_l2_merge_tests.svh"
`include "rvm_l2_late_tests.svh"
`include "rvm_l2_store_tests.svh"
`include "rvm_l2_correct_tests.svh"
`include "rvm_l2_lock_tests.svh"
`include "rvm_l2_drop_tests.svh"
`include "rvm_l2_amo_error_tests.svh"
`include "rvm_l2_contain_tests.svh"
`include "rvm_l2_fill_error_tests.svh"

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // read channel
  // ready signals change only at clock edges
  // a nonzero read_interval makes the read port ready in one cycle of that many
  logic        rd_ready_random;
  logic        wr_req_ready_random;
  logic        wr_data_ready_random;
  int unsigned read_interval;

  always @(posedge clk) begin
    rd_ready_random      <= read_interval != 0 ? cycle % read_interval == 0
                                               : $urandom_range(0, 3) != 0;
    wr_req_ready_random  <= $urandom_range(0, 3) != 0;
    wr_data_ready_random <= $urandom_range(0, 3) != 0;
  end

  assign rd_req_ready = rst_n && rd_ready_random;

  int unsigned memory_reads;
  int unsigned memory_writes;

  always @(posedge clk) begin
    if (rst_n && rd_req_valid && rd_req_ready) memory_reads++;
    if (rst_n && wr_req_valid && wr_req_ready) memory_writes++;
  end

  always @(posedge clk) begin
    rd_rsp_valid <= 1'b0;
    if (rst_n && rd_req_valid && rd_req_ready) begin
      // read data is taken when the request is accepted
      line_image_t image_at_request;
      image_at_request = memory_line(rd_req.line);
      for (int b = 0; b <= int'(rd_req.beats); b++) begin
        beat_t beat;
        beat.due    = cycle + read_latency + $urandom_range(0, 16);
        beat.mshr   = rd_req.mshr;
        beat.line   = rd_req.line;
        beat.sector = rd_req.first + 2'(b);
        beat.data   = image_at_request[256*beat.sector+:256];
        beats.push_back(beat);
      end
    end
    if (rst_n) begin
      for (int i = 0; i < beats.size(); i++) begin
        if (beats[i].due <= cycle) begin
          rd_rsp_valid  <= 1'b1;
          rd_rsp.mshr   <= beats[i].mshr;
          rd_rsp.sector <= beats[i].sector;
          rd_rsp.data   <= beats[i].data;
          rd_rsp.error  <= 1'b0;
          rd_rsp.resp   <= RVM_AXI_OKAY;
          rd_rsp.poison <= 1'b0;
          if (read_fault.exists(
                  beats[i].line
              ) && read_fault[beats[i].line][beats[i].sector] != 2'b00) begin
            rd_rsp.error <= read_fault[beats[i].line][beats[i].sector][0];
            rd_rsp.resp   <= read_fault[beats[i].line][beats[i].sector][0] ? RVM_AXI_DECERR : RVM_AXI_OKAY;
            rd_rsp.poison <= read_fault[beats[i].line][beats[i].sector][1];
            read_fault[beats[i].line][beats[i].sector] = 2'b00;
          end
          beats.delete(i);
          break;
        end
      end
    end
  end

  // write channel
  assign wr_req_ready  = rst_n && (aw_hold ? aw_release : wr_req_ready_random);
  assign wr_data_ready = rst_n && write_burst.size() != 0 && wr_data_ready_random;

  always @(posedge clk) begin
    wr_rsp_valid <= 1'b0;
    if (rst_n && wr_req_valid && wr_req_ready) begin
      if (write_line_busy.exists(wr_req.line) && write_line_busy[wr_req.line]) begin
        $display("error: ", "two writes to line %h outstanding", wr_req.line);
        errors++;
      end
      write_line_busy[wr_req.line] = 1'b1;
      write_burst.push_back(wr_req);
      write_beat <= wr_req.first;
    end
    if (rst_n && wr_data_valid && wr_data_ready) begin
      line_image_t image;
      rvm_mem_wr_req_t burst;
      logic [1:0] sector;
      burst  = write_burst[0];
      sector = write_beat;
      if (sector == burst.first) burst_strobe = '0;
      burst_data[256*sector+:256] = wr_data.data;
      burst_strobe[32*sector+:32] = wr_data.strb;
      write_beat <= write_beat + 1'b1;
      if (wr_data.last) begin
        bresp_t response;
        if (sector != burst.first + burst.beats) begin
          $display("error: ", "write burst length mismatch");
          errors++;
        end
        response.due    = cycle + write_latency + $urandom_range(0, 20);
        response.entry  = burst.entry;
        response.error  = 1'b0;
        response.line   = burst.line;
        response.data   = burst_data;
        response.strobe = burst_strobe;
        if (write_faults.exists(burst.line) && write_faults[burst.line] != 0) begin
          response.error = 1'b1;
          write_faults[burst.line]--;
        end
        bresps.push_back(response);
        write_burst.pop_front();
        write_line_busy[burst.line] = 1'b0;
      end
    end
    if (rst_n) begin
      for (int i = 0; i < bresps.size(); i++) begin
        if (bresp_hold ? i == 0 && bresp_release : bresps[i].due <= cycle) begin
          line_image_t image;
          wr_rsp_valid <= 1'b1;
          wr_rsp.entry <= bresps[i].entry;
          wr_rsp.error <= bresps[i].error;
          if (!write_responses.exists(bresps[i].line)) write_responses[bresps[i].line] = 0;
          write_responses[bresps[i].line]++;
          if (!bresps[i].error) begin
            image = memory_line(bresps[i].line);
            for (int b = 0; b < 128; b++) begin
              if (bresps[i].strobe[b]) image[8*b+:8] = bresps[i].data[8*b+:8];
            end
            memory[bresps[i].line] = image;
          end
          bresps.delete(i);
          break;
        end
      end
    end
  end

  // responses: the crossbar buffer always drains, so each credit returns the next cycle
  always @(posedge clk) begin
    rsp_credit <= rst_n && rsp_valid;
    if (rst_n && rsp_valid) begin
      unique case (rsp.kind)
        RVM_RSP_FILL: begin
          rvm_l2_pending p;
          p = reads[rsp.id];
          if (p == null || !p.left[rsp.sector]) begin
            $display("error: ", "unexpected fill id %0d sector %0d", rsp.id, rsp.sector);
            errors++;
          end else begin
            checks++;
            if (rsp.status != (p.bad[rsp.sector] ? RVM_ERR_DATA : RVM_ERR_NONE)
                || (rsp.status == RVM_ERR_NONE
                    && !reference.in_window(
                    p.line, p.first_version, rsp.sector, rsp.data
                )) || (rsp.status == RVM_ERR_NONE && p.exact &&
                       rsp.data != p.expect_data[256*rsp.sector+:256])) begin
              $display("error: ", "fill line %h sector %0d: status %0d data %h, expected %h",
                       p.line, rsp.sector, rsp.status, rsp.data,
                       p.expect_data[256*rsp.sector+:256]);
              errors++;
            end
            if (rsp.dst != 4'd0 || rsp.port != rsp.id[0]) begin
              $display("error: ", "fill routed to %0d port %0d", rsp.dst, rsp.port);
              errors++;
            end
            p.left[rsp.sector] = 1'b0;
            if (p.left == '0) begin
              line_reads[p.line]--;
              reads[rsp.id] = null;
            end
          end
        end
        RVM_RSP_ATOMIC: begin
          rvm_l2_pending p;
          p = reads[rsp.id];
          if (p == null || p.kind != RVM_REQ_ATOMIC) begin
            $display("error: unexpected atomic response id %0d", rsp.id);
            errors++;
          end else begin
            checks++;
            if (rsp.status != p.expect_status
                || (p.expect_status != RVM_ERR_DATA && rsp.data[127:0] != p.expect_old)) begin
              $display("error: atomic line %h: status %0d old %h, expected %h", p.line, rsp.status,
                       rsp.data[127:0], p.expect_old);
              errors++;
            end
            // a system-shared atomic is answered after a write response of its line
            if (p.sys_shared && (!write_responses.exists(p.line)
                                 || write_responses[p.line] == p.write_responses)) begin
              $display("error: system-shared atomic line %h answered before its write response",
                       p.line);
              errors++;
            end
            line_writes[p.line]--;
            reads[rsp.id] = null;
          end
        end
        RVM_RSP_SYSINV: begin
          if (sysinv_pending[rsp.dst] == 0) begin
            $display("error: unexpected system invalidation ack to %0d", rsp.dst);
            errors++;
          end else begin
            checks++;
            sysinv_pending[rsp.dst]--;
          end
        end
        RVM_RSP_ACK: begin
          rvm_l2_pending p;
          p = writes[rsp.warp];
          if (p == null) begin
            $display("error: ", "unexpected ack warp %0d", rsp.warp);
            errors++;
          end else begin
            checks++;
            if (rsp.status != p.expect_status) begin
              $display("error: ", "ack warp %0d status %0d", rsp.warp, rsp.status);
              errors++;
            end
            line_writes[p.line]--;
            writes[rsp.warp] = null;
          end
        end
        default: begin
          $display("error: ", "unexpected response kind %0d", rsp.kind);
          errors++;
        end
      endcase
    end
  end


  bit trace;
  bit watch_valid;
  rvm_line_t watch_line;
  initial begin
    trace = $test$plusargs("trace");
    watch_valid = $value$plusargs("watch=%h", watch_line);
  end

  always @(posedge clk) begin
    if (trace && req_valid)
      $display(
          "%0d req kind %0d line %h id %0d warp %0d", cycle, req.kind, req.line, req.id, req.warp
      );
    if (trace && rsp_valid)
      $display(
          "%0d rsp kind %0d id %0d warp %0d sector %0d status %0d",
          cycle,
          rsp.kind,
          rsp.id,
          rsp.warp,
          rsp.sector,
          rsp.status
      );
    if (trace && rd_req_valid && rd_req_ready)
      $display(
          "%0d rd_req mshr %0d line %h first %0d beats %0d",
          cycle,
          rd_req.mshr,
          rd_req.line,
          rd_req.first,
          rd_req.beats
      );
    if (trace && rd_rsp_valid)
      $display("%0d rd_rsp mshr %0d sector %0d", cycle, rd_rsp.mshr, rd_rsp.sector);
    if (trace && cycle % 1000 == 0) $display("%0d cycle", cycle);
    if (watch_valid && req_valid && req.line == watch_line)
      $display(
          "%0d W req kind %0d sys %0d scope %0d pol %0d sector %0d mask %h data %h id %0d warp %0d",
          cycle,
          req.kind,
          req.sys_shared,
          req.scope,
          req.policy,
          req.sector,
          req.byte_mask,
          req.data,
          req.id,
          req.warp
      );
    if (watch_valid && wr_req_valid && wr_req_ready && wr_req.line == watch_line)
      $display(
          "%0d W wr_req entry %0d first %0d beats %0d",
          cycle,
          wr_req.entry,
          wr_req.first,
          wr_req.beats
      );
    if (watch_valid && wr_data_valid && wr_data_ready && write_burst.size() != 0 && write_burst[0].line == watch_line)
      $display("%0d W wr_data strb %h data %h", cycle, wr_data.strb, wr_data.data);
    if (watch_valid && wr_rsp_valid) $display("%0d W wr_rsp entry %0d", cycle, wr_rsp.entry);
    if (watch_valid && rd_req_valid && rd_req_ready && rd_req.line == watch_line)
      $display(
          "%0d W rd_req mshr %0d first %0d beats %0d",
          cycle,
          rd_req.mshr,
          rd_req.first,
          rd_req.beats
      );
    if (watch_valid && rsp_valid && (rsp.kind == RVM_RSP_ACK || rsp.kind == RVM_RSP_SYSINV))
      $display("%0d W rsp kind %0d warp %0d dst %0d", cycle, rsp.kind, rsp.warp, rsp.dst);
    if (watch_valid && rsp_valid && rsp.kind == RVM_RSP_FILL && reads[rsp.id] != null && reads[rsp.id].line == watch_line)
      $display("%0d W fill id %0d sector %0d data %h", cycle, rsp.id, rsp.sector, rsp.data);
  end

  assign err_ready = 1'b1;

  // error records: each must be expected, by event and address
  typedef struct {
    rvm_event_e event_type;
    rvm_addr_t  addr;
    bit         uncontained;
  } record_t;
  record_t expected_records[$];
  int unsigned records_seen;

  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      bit found;
      found = 1'b0;
      records_seen++;
      foreach (expected_records[i]) begin
        if (!found && expected_records[i].event_type == err.event_type
            && expected_records[i].addr == err.addr
            && expected_records[i].uncontained == err.uncontained) begin
          found = 1'b1;
          expected_records.delete(i);
        end
      end
      if (err.event_type == RVM_EV_AXI_READ && err.syndrome != 8'(RVM_AXI_DECERR)) found = 1'b0;
      if ((err.event_type == RVM_EV_ECC_SINGLE || err.event_type == RVM_EV_ECC_DOUBLE
           || err.event_type == RVM_EV_TAG_SINGLE || err.event_type == RVM_EV_TAG_DOUBLE)
          && err.syndrome == 8'd0)
        found = 1'b0;
      if (!found && tolerate_tag_on && err.event_type == RVM_EV_TAG_SINGLE
          && err.addr == tolerate_tag_addr && err.syndrome != 8'd0) begin
        found = 1'b1;
        tolerated_tag_records++;
      end
      if (!found || err.unit != RVM_UNIT_SLICE || err.index != 4'd0 || err.warp_valid) begin
        $display("error: unexpected error record event %0d addr %h uncontained %0d",
                 err.event_type, err.addr, err.uncontained);
        errors++;
      end else begin
        checks++;
      end
    end
  end

  task automatic expect_record(input rvm_event_e event_type, input rvm_addr_t addr,
                               input bit uncontained);
    record_t r;
    r.event_type  = event_type;
    r.addr        = addr;
    r.uncontained = uncontained;
    expected_records.push_back(r);
  endtask

  task automatic check_records();
    repeat (100) @(posedge clk);
    if (expected_records.size() != 0) begin
      $display("error: %0d expected records missing, first event %0d addr %h",
               expected_records.size(), expected_records[0].event_type, expected_records[0].addr);
      errors++;
      expected_records.delete();
    end
  endtask

  // fault injection into the tag and data rams
  localparam int unsigned TagW = RVM_LINE_W - $clog2(Sets);
  localparam int unsigned EntryW = TagW + 13;
  localparam int unsigned TagCodeW = EntryW + 7;

  function automatic int way_of(input rvm_line_t line);
    logic [$clog2(Sets)-1:0] set;
    logic [        TagW-1:0] tag;
    set = line[SliceBits+:$clog2(Sets)];
    tag = TagW'({line >> (SliceBits + $clog2(Sets)), line[SliceBits-1:0]});
    for (int w = 0; w < CFG.l2_ways; w++) begin
      logic [EntryW-1:0] entry;
      entry = dut.u_tag.u_ram.memory[set][TagCodeW*w+:EntryW];
      if (entry[3:0] != '0 && entry[EntryW-1-:TagW] == tag) return w;
    end
    return -1;
  endfunction

  int unsigned flip_way;
  int unsigned flip_sector;
  int unsigned flip_row;
  int unsigned flip_bit;
  bit          flip_now;

  for (genvar w = 0; w < 8; w++) begin : gen_flip_way
    for (genvar s = 0; s < 4; s++) begin : gen_flip_sector
      always @(negedge clk) begin
        if (flip_now && flip_way % 8 == w && flip_sector == s) begin
          dut.u_data.gen_way[w].gen_sector[s].u_bank.memory[flip_row][flip_bit] =
              !dut.u_data.gen_way[w].gen_sector[s].u_bank.memory[flip_row][flip_bit];
        end
      end
    end
  end

  task automatic flip_data(input rvm_line_t line, input int unsigned sector,
                           input int unsigned bit_index);
    int way;
    way = way_of(line);
    if (way < 0) begin
      $display("error: line %h is not resident for a fault", line);
      errors++;
      return;
    end
    flip_way    = way;
    flip_sector = sector;
    flip_row    = 2 * int'(line[SliceBits+:$clog2(Sets)]) + way / 8;
    flip_bit    = bit_index;
    flip_now    = 1'b1;
    @(negedge clk);
    #1;
    flip_now = 1'b0;
  endtask

  // event pulses of the slice
  int unsigned scrub_passes;
  int unsigned scrub_corrected;
  int unsigned scrub_uncorrectable;
  int unsigned ecc_corrected;
  int unsigned ecc_uncorrectable;

  always @(posedge clk) begin
    if (rst_n) begin
      scrub_passes        += int'(events.scrub_pass);
      scrub_corrected     += int'(events.scrub_corrected);
      scrub_uncorrectable += int'(events.scrub_uncorrectable);
      ecc_corrected       += int'(events.ecc_corrected);
      ecc_uncorrectable   += int'(events.ecc_uncorrectable);
    end
  end

  // stimulus
  function automatic rvm_line_t line_in_set(input int unsigned set, input int unsigned tag);
    return rvm_line_t'((64'(tag) << (SliceBits + $clog2(Sets))) | (64'(set) << SliceBits));
  endfunction

  // driver: one flit per cycle while a credit is held
  rvm_req_flit_t send_queue[$];

  task automatic send(input rvm_req_flit_t flit);
    send_queue.push_back(flit);
    while (send_queue.size() != 0) @(posedge clk);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      credits = CFG.l2_in_depth;
    end else begin
      if (req_credit) credits++;
      req_valid <= 1'b0;
      if (send_queue.size() != 0 && credits != 0) begin
        req       <= send_queue.pop_front();
        req_valid <= 1'b1;
        credits--;
      end
    end
  end

  // ids 0 to 31 for reads and 32 to 63 for atomics, as in the L1
  function automatic int free_read_slot();
    for (int i = 0; i < 32; i++) if (reads[i] == null) return i;
    return -1;
  endfunction

  function automatic int free_atomic_slot();
    for (int i = 32; i < 64; i++) if (reads[i] == null) return i;
    return -1;
  endfunction

  task automatic issue_atomic(input rvm_line_t line, input logic [1:0] sector, input rvm_amo_e op,
                              input bit wide, input logic [1:0] lanes, input logic [1:0][2:0] word,
                              input rvm_sector_data_t data, input bit sys_shared = 1'b0,
                              input rvm_err_e status = RVM_ERR_NONE);
    rvm_req_flit_t flit;
    rvm_l2_pending p;
    int slot;
    slot = free_atomic_slot();
    while (slot < 0) begin
      @(posedge clk);
      slot = free_atomic_slot();
    end
    p               = new();
    p.kind          = RVM_REQ_ATOMIC;
    p.line          = line;
    p.expect_old    = reference.atomic(line, sector, op, wide, lanes, word, data);
    p.expect_status = status;
    p.bad           = '0;
    p.sent_cycle    = cycle;
    p.sys_shared    = sys_shared;
    p.write_responses = write_responses.exists(line) ? write_responses[line] : 0;
    reads[slot]     = p;
    if (!line_writes.exists(line)) line_writes[line] = 0;
    line_writes[line]++;
    flit           = '0;
    flit.kind      = RVM_REQ_ATOMIC;
    flit.id        = 6'(slot);
    flit.line      = line;
    flit.sector    = sector;
    flit.amo       = op;
    flit.amo_wide  = wide;
    flit.amo_valid = lanes;
    flit.amo_word  = word;
    flit.data      = data;
    flit.policy    = RVM_POL_NORMAL;
    flit.scope     = RVM_SCOPE_DEV;
    flit.sys_shared = sys_shared;
    send(flit);
  endtask

  task automatic random_atomic(input rvm_line_t line, input bit sys_shared = 1'b0);
    rvm_amo_e                    op;
    bit                          wide;
    logic             [1:0]      lanes;
    logic             [1:0][2:0] word;
    rvm_sector_data_t            data;
    logic             [1:0]      sector;
    sector = 2'($urandom_range(0, 3));
    op    = rvm_amo_e'($urandom_range(0, 9));
    wide  = $urandom_range(0, 1) == 1;
    lanes = 2'($urandom_range(1, 3));
    for (int k = 0; k < 2; k++) begin
      word[k] = 3'($urandom_range(0, 7));
      if (wide) word[k][0] = 1'b0;
    end
    if ($urandom_range(0, 3) == 0) word[1] = word[0];
    data = random_data();
    // compare values that sometimes match
    if (op == RVM_AMO_CAS && $urandom_range(0, 1) == 1) begin
      line_image_t image;
      image = reference.get(line);
      data[64+:64] = wide ? image[256*sector+32*word[0]+:64] : {32'h0, image[256*sector+32*word[0]+:32]};
    end
    issue_atomic(line, sector, op, wide, lanes, word, data, sys_shared);
  endtask

  function automatic int free_write_slot();
    for (int i = 0; i < 48; i++) if (writes[i] == null) return i;
    return -1;
  endfunction

  task automatic issue_read(input rvm_line_t line, input rvm_sector_mask_t sectors,
                            input rvm_policy_e policy, input rvm_sector_mask_t bad = '0,
                            input bit sys_shared = 1'b0, input rvm_scope_e scope = RVM_SCOPE_WG,
                            input bit exact = 1'b0);
    rvm_req_flit_t flit;
    rvm_l2_pending p;
    int slot;
    slot = free_read_slot();
    while (slot < 0 || (line_writes.exists(
        line
    ) && line_writes[line] != 0 && 0)) begin
      @(posedge clk);
      slot = free_read_slot();
    end
    p               = new();
    p.kind          = RVM_REQ_READ;
    p.line          = line;
    p.left          = sectors;
    p.expect_data   = reference.get(line);
    p.first_version = reference.version(line);
    p.expect_status = RVM_ERR_NONE;
    p.bad           = bad;
    p.exact         = exact;
    p.sent_cycle    = cycle;
    reads[slot]     = p;
    if (!line_reads.exists(line)) line_reads[line] = 0;
    line_reads[line]++;
    flit            = '0;
    flit.kind       = RVM_REQ_READ;
    flit.id         = 6'(slot);
    flit.line       = line;
    flit.sectors    = sectors;
    flit.policy     = policy;
    flit.scope      = scope;
    flit.sys_shared = sys_shared;
    send(flit);
  endtask

  task automatic issue_write(input rvm_line_t line, input logic [1:0] sector,
                             input rvm_sector_be_t mask, input rvm_sector_data_t data,
                             input rvm_policy_e policy, input rvm_err_e status = RVM_ERR_NONE,
                             input bit sys_shared = 1'b0);
    rvm_req_flit_t flit;
    rvm_l2_pending p;
    int slot;
    slot = free_write_slot();
    while (slot < 0) begin
      @(posedge clk);
      slot = free_write_slot();
    end
    p               = new();
    p.kind          = RVM_REQ_WRITE;
    p.line          = line;
    p.expect_status = status;
    p.sent_cycle    = cycle;
    writes[slot]    = p;
    if (!line_writes.exists(line)) line_writes[line] = 0;
    line_writes[line]++;
    reference.write(line, sector, mask, data);
    flit            = '0;
    flit.kind       = RVM_REQ_WRITE;
    flit.warp       = 6'(slot);
    flit.line       = line;
    flit.sector     = sector;
    flit.byte_mask  = mask;
    flit.data       = data;
    flit.policy     = policy;
    flit.scope      = RVM_SCOPE_WG;
    flit.sys_shared = sys_shared;
    send(flit);
  endtask

  function automatic rvm_sector_data_t random_data();
    rvm_sector_data_t data;
    for (int i = 0; i < 8; i++) data[32*i+:32] = $urandom;
    return data;
  endfunction

  function automatic rvm_sector_be_t random_mask();
    unique case ($urandom_range(
        0, 3
    ))
      0: return '1;
      1: return rvm_sector_be_t'({$urandom});
      2: return rvm_sector_be_t'(8'hff) << (8 * $urandom_range(0, 3));
      default: return rvm_sector_be_t'(1) << $urandom_range(0, 31);
    endcase
  endfunction

  task automatic drain();
    int unsigned start;
    start = cycle;
    forever begin
      bit busy;
      busy = 1'b0;
      foreach (reads[i]) if (reads[i] != null) busy = 1'b1;
      foreach (writes[i]) if (writes[i] != null) busy = 1'b1;
      foreach (sysinv_pending[i]) if (sysinv_pending[i] != 0) busy = 1'b1;
      if (!busy) break;
      if (cycle - start > Watchdog) begin
        $display("error: ", "watchdog: requests not answered");
        errors++;
        break;
      end
      @(posedge clk);
    end
  endtask

  // one request at a time to a line with a read outstanding, any number of writes
  function automatic bit line_ready(input rvm_line_t line, input bit is_read);
    if (line_reads.exists(line) && line_reads[line] != 0) return 1'b0;
    if (!is_read) return 1'b1;
    return 1'b1;
  endfunction

  task automatic random_phase(input int unsigned count, input int unsigned sets_used,
                              input int unsigned tags_used, input bit system = 1'b0,
                              input int unsigned first_tag = 1, input bit racy = 1'b0);
    for (int n = 0; n < count && !abort; n++) begin
      rvm_line_t   line;
      bit          is_read;
      bit          is_atomic;
      bit          sys_line;
      rvm_policy_e policy;
      int unsigned pick;
      pick = $urandom_range(0, 9);
      is_read = pick < 4;
      is_atomic = pick >= 8;
      line = line_in_set($urandom_range(0, sets_used - 1),
                         first_tag + $urandom_range(0, tags_used - 1));
      pick = $urandom_range(0, 9);
      policy = pick < 7 ? RVM_POL_NORMAL : (pick < 9 ? RVM_POL_STREAM : RVM_POL_UNCACHED);
      if (trace) $display("%0d op %0d read %0d line %h", cycle, n, is_read, line);
      while (!racy && !line_ready(line, is_read)) @(posedge clk);
      // lines of odd tags belong to system-shared pages in the system mix
      sys_line = system && line[SliceBits+$clog2(Sets)];
      if (system && $urandom_range(0, 49) == 0) send_sysinv($urandom_range(0, 15));
      if (is_atomic) begin
        random_atomic(line, sys_line);
      end else if (is_read) begin
        rvm_sector_mask_t sectors;
        rvm_scope_e       scope;
        sectors = rvm_sector_mask_t'($urandom_range(1, 15));
        scope   = rvm_scope_e'($urandom_range(0, 2));
        issue_read(line, sectors, policy, '0, sys_line, scope);
      end else begin
        issue_write(line, 2'($urandom_range(0, 3)), random_mask(), random_data(), policy,
                    RVM_ERR_NONE, sys_line);
      end
    end
    if (!abort) drain();
  endtask

  function automatic rvm_addr_t sector_addr(input rvm_line_t line, input int unsigned sector);
    return {line, 2'(sector), 5'b0};
  endfunction

  task automatic flip_tag(input rvm_line_t line, input int way, input int unsigned bit_index);
    int unsigned set;
    set = int'(line[SliceBits+:$clog2(Sets)]);
    dut.u_tag.u_ram.memory[set][TagCodeW*way+bit_index] = !dut.u_tag.u_ram.memory[set][TagCodeW*way+bit_index];
  endtask

  // ecc: corrected and uncorrectable errors in clean and dirty sectors and in tags
  task automatic ecc_phase();
    rvm_line_t clean_line;
    rvm_line_t dirty_line;
    rvm_line_t tag_line;
    int        way;
    clean_line = line_in_set(10, 1);
    dirty_line = line_in_set(11, 1);
    tag_line   = line_in_set(12, 1);

    issue_read(clean_line, 4'hf, RVM_POL_NORMAL);
    drain();
    flip_data(clean_line, 1, 17);
    expect_record(RVM_EV_ECC_SINGLE, sector_addr(clean_line, 1), 1'b0);
    issue_read(clean_line, 4'hf, RVM_POL_NORMAL);
    drain();
    issue_read(clean_line, 4'hf, RVM_POL_NORMAL);
    drain();
    check_records();

    flip_data(clean_line, 2, 3);
    flip_data(clean_line, 2, 60);
    expect_record(RVM_EV_ECC_DOUBLE, sector_addr(clean_line, 2), 1'b0);
    issue_read(clean_line, 4'b0110, RVM_POL_NORMAL, 4'b0100);
    drain();
    check_records();
    issue_read(clean_line, 4'hf, RVM_POL_NORMAL);
    drain();
    check_records();

    // uncorrectable errors in two sectors of one read make one record each
    clean_line = line_in_set(10, 2);
    issue_read(clean_line, 4'hf, RVM_POL_NORMAL);
    drain();
    flip_data(clean_line, 1, 3);
    flip_data(clean_line, 1, 9);
    flip_data(clean_line, 3, 70);
    flip_data(clean_line, 3, 75);
    expect_record(RVM_EV_ECC_DOUBLE, sector_addr(clean_line, 1), 1'b0);
    expect_record(RVM_EV_ECC_DOUBLE, sector_addr(clean_line, 3), 1'b0);
    issue_read(clean_line, 4'b1010, RVM_POL_NORMAL, 4'b1010);
    drain();
    check_records();
    issue_read(clean_line, 4'hf, RVM_POL_NORMAL, 4'b1000);
    expect_record(RVM_EV_ECC_DOUBLE, sector_addr(clean_line, 3), 1'b0);
    drain();
    check_records();
    issue_read(clean_line, 4'hf, RVM_POL_NORMAL);
    drain();
    check_records();

    issue_write(dirty_line, 2'd0, '1, random_data(), RVM_POL_NORMAL);
    drain();
    flip_data(dirty_line, 0, 5);
    flip_data(dirty_line, 0, 6);
    expect_record(RVM_EV_ECC_DOUBLE, sector_addr(dirty_line, 0), 1'b0);
    issue_read(dirty_line, 4'b0001, RVM_POL_NORMAL, 4'b0001);
    drain();
    issue_read(dirty_line, 4'b0001, RVM_POL_NORMAL, 4'b0001);
    drain();
    issue_write(dirty_line, 2'd0, 32'h0000_00f0, random_data(), RVM_POL_NORMAL, RVM_ERR_WRITE);
    drain();
    issue_read(dirty_line, 4'b0011, RVM_POL_NORMAL, 4'b0001);
    drain();
    issue_write(dirty_line, 2'd0, '1, random_data(), RVM_POL_NORMAL);
    drain();
    issue_read(dirty_line, 4'b0001, RVM_POL_NORMAL);
    drain();
    check_records();

    issue_read(tag_line, 4'hf, RVM_POL_NORMAL);
    drain();
    way = way_of(tag_line);
    flip_tag(tag_line, way, 20);
    expect_record(RVM_EV_TAG_SINGLE, rvm_addr_t'(12 * 16) + rvm_addr_t'(way), 1'b0);
    issue_read(tag_line, 4'hf, RVM_POL_NORMAL);
    drain();
    check_records();
    // the line is clean, but its record is uncontained all the same, because the dirty bits are
    // part of the damaged entry
    flip_tag(tag_line, way, 20);
    flip_tag(tag_line, way, 30);
    expect_record(RVM_EV_TAG_DOUBLE, rvm_addr_t'(12 * 16) + rvm_addr_t'(way), 1'b1);
    issue_read(tag_line, 4'hf, RVM_POL_NORMAL);
    drain();
    check_records();

    // an uncorrectable tag of a dirty line drops the way with an uncontained record, and no
    // eviction of the set writes anything, because the address of the dirty data is not known
    begin
      automatic rvm_line_t lost_line = line_in_set(16, 1);
      automatic rvm_line_t none[$];
      automatic int unsigned reads_before;
      issue_write(lost_line, 2'd1, '1, random_data(), RVM_POL_NORMAL);
      drain();
      way = way_of(lost_line);
      writeback_set = 16;
      writebacks.delete();
      flip_tag(lost_line, way, 20);
      flip_tag(lost_line, way, 30);
      expect_record(RVM_EV_TAG_DOUBLE, rvm_addr_t'(16 * CFG.l2_ways) + rvm_addr_t'(way), 1'b1);
      reference.set(lost_line, memory_line(lost_line));
      reads_before = memory_reads;
      issue_read(lost_line, 4'hf, RVM_POL_NORMAL);
      drain();
      check_records();
      if (memory_reads == reads_before) begin
        $display("error: dirty line with an uncorrectable tag still served from its way");
        errors++;
      end
      for (int t = 2; t <= CFG.l2_ways + 1; t++) begin
        issue_read(line_in_set(16, t), 4'hf, RVM_POL_NORMAL);
      end
      drain();
      expect_writebacks(none, "set of a dirty line dropped for its tag");
      writeback_set = -1;
    end

    // a single-bit error in a lower way does not hide a double-bit error in a higher one
    begin
      automatic rvm_line_t low_line = line_in_set(17, 1);
      automatic rvm_line_t high_line = line_in_set(17, 2);
      automatic int low_way, high_way;
      issue_write(low_line, 2'd0, '1, random_data(), RVM_POL_NORMAL);
      issue_write(high_line, 2'd2, '1, random_data(), RVM_POL_NORMAL);
      drain();
      low_way  = way_of(low_line);
      high_way = way_of(high_line);
      if (low_way > high_way) begin
        automatic rvm_line_t swap_line = low_line;
        automatic int swap_way = low_way;
        low_line  = high_line;
        low_way   = high_way;
        high_line = swap_line;
        high_way  = swap_way;
      end
      reference.set(high_line, memory_line(high_line));
      flip_tag(low_line, low_way, 20);
      flip_tag(high_line, high_way, 20);
      flip_tag(high_line, high_way, 30);
      expect_record(RVM_EV_TAG_DOUBLE, rvm_addr_t'(17 * CFG.l2_ways) + rvm_addr_t'(high_way), 1'b1);
      issue_read(low_line, 4'hf, RVM_POL_NORMAL);
      drain();
      check_records();
      issue_read(low_line, 4'hf, RVM_POL_NORMAL);
      drain();
      check_records();
    end
  endtask

  // patrol scrubber: one pass finds and handles every error with no request, the next finds none
  task automatic wait_scrub_pass(input logic [15:0] interval);
    int unsigned passes;
    int unsigned start;
    passes = scrub_passes;
    start = cycle;
    scrub_interval = interval;
    while (scrub_passes == passes) begin
      if (cycle - start > 100000) begin
        $display("error: no scrub pass within 100000 cycles at interval %0d", interval);
        errors++;
        break;
      end
      @(posedge clk);
    end
    scrub_interval = '0;
    if (trace) $display("%0d scrub pass done in %0d cycles", cycle, cycle - start);
  endtask

  task automatic scrub_phase();
    rvm_line_t   clean_line;
    rvm_line_t   dirty_line;
    rvm_line_t   tag_line;
    int          way;
    int unsigned corrected;
    int unsigned uncorrectable;
    int unsigned reads_before;
    clean_line = line_in_set(50, 1);
    dirty_line = line_in_set(51, 1);
    tag_line   = line_in_set(52, 1);
    issue_read(clean_line, 4'hf, RVM_POL_NORMAL);
    issue_read(tag_line, 4'hf, RVM_POL_NORMAL);
    issue_read(dirty_line, 4'hf, RVM_POL_NORMAL);
    drain();
    issue_write(dirty_line, 2'd0, '1, random_data(), RVM_POL_NORMAL);
    issue_write(dirty_line, 2'd1, '1, random_data(), RVM_POL_NORMAL);
    drain();
    corrected     = scrub_corrected;
    uncorrectable = scrub_uncorrectable;

    flip_data(clean_line, 0, 7);
    flip_data(clean_line, 2, 3);
    flip_data(clean_line, 2, 9);
    flip_data(dirty_line, 0, 70);
    flip_data(dirty_line, 1, 70);
    flip_data(dirty_line, 1, 75);
    way = way_of(tag_line);
    flip_tag(tag_line, way, 20);
    expect_record(RVM_EV_ECC_SINGLE, sector_addr(clean_line, 0), 1'b0);
    expect_record(RVM_EV_ECC_DOUBLE, sector_addr(clean_line, 2), 1'b0);
    expect_record(RVM_EV_ECC_SINGLE, sector_addr(dirty_line, 0), 1'b0);
    expect_record(RVM_EV_ECC_DOUBLE, sector_addr(dirty_line, 1), 1'b0);
    expect_record(RVM_EV_TAG_SINGLE, rvm_addr_t'(52 * 16) + rvm_addr_t'(way), 1'b0);
    wait_scrub_pass(16'd50);
    check_records();
    if (scrub_corrected - corrected != 3 || scrub_uncorrectable - uncorrectable != 2) begin
      $display("error: scrub counted %0d corrected and %0d uncorrectable, 3 and 2 expected",
               scrub_corrected - corrected, scrub_uncorrectable - uncorrectable);
      errors++;
    end

    // nothing is left to find, and the request counters never moved
    corrected     = ecc_corrected + ecc_uncorrectable;
    uncorrectable = scrub_corrected + scrub_uncorrectable;
    wait_scrub_pass(16'd1);
    check_records();
    if (scrub_corrected + scrub_uncorrectable != uncorrectable) begin
      $display("error: second scrub pass found errors");
      errors++;
    end
    if (ecc_corrected + ecc_uncorrectable != corrected) begin
      $display("error: request ECC events counted during a scrub pass");
      errors++;
    end

    // the clean sector with a double error was dropped, the dirty one is poisoned
    reads_before = memory_reads;
    issue_read(clean_line, 4'hf, RVM_POL_NORMAL);
    drain();
    if (memory_reads == reads_before) begin
      $display("error: clean sector with a double error still resident after the scrub");
      errors++;
    end
    issue_read(dirty_line, 4'hf, RVM_POL_NORMAL, 4'b0010);
    issue_read(tag_line, 4'hf, RVM_POL_NORMAL);
    drain();
    check_records();
    issue_write(dirty_line, 2'd1, '1, random_data(), RVM_POL_NORMAL);
    drain();
  endtask

  // a double-bit tag error between the read and the write of an acknowledged read-modify-write
  rvm_line_t   window_line;
  bit          window_armed;
  int unsigned window_wait;
  bit          window_record;
  int unsigned window_set;
  int unsigned window_way;
  int unsigned window_flips;

  // the flip lands after the tag write of the update stage, which reaches the ram a cycle later
  always @(negedge clk) begin
    if (window_wait != 0) begin
      window_wait--;
      if (window_wait == 0) begin
        flip_tag(line_in_set(window_set, 0), int'(window_way), 20);
        flip_tag(line_in_set(window_set, 0), int'(window_way), 30);
        if (window_record) begin
          expect_record(RVM_EV_TAG_DOUBLE, rvm_addr_t'(window_set * 16 + window_way), 1'b1);
        end
        window_flips++;
      end
    end
    if (window_armed && dut.t_valid && dut.t_kind == rvm_l2_pkg::PASS_REQ && dut.lock_alloc
        && dut.t_line == window_line) begin
      window_set   = int'(dut.t_set);
      window_way   = int'(dut.lock_alloc_way);
      window_wait  = 2;
      window_armed = 1'b0;
    end
  end

  task automatic rmw_tag_phase();
    rvm_line_t   line;
    int unsigned flips;

    // partial write to a valid sector of a clean line
    line = line_in_set(13, 1);
    issue_read(line, 4'hf, RVM_POL_NORMAL);
    drain();
    flips         = window_flips;
    window_line   = line;
    window_record = 1'b1;
    window_armed  = 1'b1;
    issue_write(line, 2'd1, 32'h00ff_f00f, random_data(), RVM_POL_NORMAL);
    drain();
    check_records();
    if (window_flips != flips + 1) begin
      $display("error: no tag flip between the read and the write of the partial write");
      errors++;
    end
    issue_read(line, 4'hf, RVM_POL_NORMAL);
    drain();

    // full-sector write that allocates the way of a dirty victim. its lock pass reads the set after
    // the new entry has been written, finds the double error, records it and rebuilds the entry
    // with its own sector, so the written data survives
    for (int t = 1; t <= CFG.l2_ways; t++) begin
      issue_write(line_in_set(14, t), 2'd2, '1, random_data(), RVM_POL_NORMAL);
    end
    drain();
    line          = line_in_set(14, CFG.l2_ways + 1);
    flips         = window_flips;
    window_line   = line;
    window_record = 1'b1;
    window_armed  = 1'b1;
    issue_write(line, 2'd3, '1, random_data(), RVM_POL_NORMAL);
    drain();
    if (window_flips != flips + 1) begin
      $display("error: no tag flip between the victim read and the write of the full-sector write");
      errors++;
    end
    check_records();
    issue_read(line, 4'hf, RVM_POL_NORMAL);
    drain();
    for (int t = 1; t <= CFG.l2_ways; t++) issue_read(line_in_set(14, t), 4'b0100, RVM_POL_NORMAL);
    drain();
  endtask

  // replacement: reference tree pseudo-lru of one set, write-backs seen on the AXI write channel
  int          writeback_set = -1;
  rvm_line_t   writebacks   [$];

  always @(posedge clk) begin
    if (rst_n && wr_req_valid && wr_req_ready
        && int'(wr_req.line[SliceBits+:$clog2(Sets)]) == writeback_set) begin
      writebacks.push_back(wr_req.line);
    end
  end

  localparam int unsigned WayBits = $clog2(CFG.l2_ways);

  function automatic int model_victim(input logic [CFG.l2_ways-2:0] tree);
    int unsigned node;
    node = 0;
    for (int level = 0; level < WayBits; level++) node = 2 * node + 1 + 32'(tree[node]);
    return int'(node) - (CFG.l2_ways - 1);
  endfunction

  // an access turns every node on its path away from the way, a streaming fill turns it toward
  function automatic logic [CFG.l2_ways-2:0] model_touch(input logic [CFG.l2_ways-2:0] tree,
                                                         input int way, input bit toward);
    int unsigned node;
    bit          upper;
    node = 0;
    for (int level = 0; level < WayBits; level++) begin
      upper      = ((way >> (WayBits - 1 - level)) & 1) == 1;
      tree[node] = toward ? upper : !upper;
      node       = 2 * node + 1 + 32'(upper);
    end
    return tree;
  endfunction

  task automatic expect_writebacks(input rvm_line_t expected[$], input string what);
    repeat (300) @(posedge clk);
    if (writebacks != expected) begin
      $display("error: %s: %0d write-backs, first %h, expected %0d, first %h", what,
               writebacks.size(), writebacks.size() != 0 ? writebacks[0] : '0, expected.size(),
               expected.size() != 0 ? expected[0] : '0);
      errors++;
    end else begin
      checks++;
    end
    writebacks.delete();
  endtask

  task automatic victim_phase();
    localparam int unsigned Set = 15;
    rvm_line_t                 resident  [CFG.l2_ways];
    logic      [CFG.l2_ways-2:0] tree;
    rvm_line_t                 expected  [$];
    rvm_line_t                 streamed;
    rvm_line_t                 next_line;
    int                        victim;
    int                        fallback;

    writeback_set = Set;
    writebacks.delete();
    tree = '0;

    // dirty lines take the empty ways from the lowest up
    for (int w = 0; w < CFG.l2_ways; w++) begin
      resident[w] = line_in_set(Set, w + 1);
      issue_write(resident[w], 2'd0, '1, random_data(), RVM_POL_NORMAL);
      drain();
      tree = model_touch(tree, w, 1'b0);
    end
    for (int n = 0; n < 12; n++) begin
      int w;
      w = $urandom_range(0, CFG.l2_ways - 1);
      issue_read(resident[w], 4'b0001, RVM_POL_NORMAL);
      drain();
      tree = model_touch(tree, w, 1'b0);
    end
    expect_writebacks(expected, "fill of an empty set");

    // victim order: each new line replaces the way the tree points to
    for (int n = 0; n < 10; n++) begin
      victim    = model_victim(tree);
      next_line = line_in_set(Set, CFG.l2_ways + 1 + n);
      issue_write(next_line, 2'd0, '1, random_data(), RVM_POL_NORMAL);
      drain();
      expected = '{resident[victim]};
      expect_writebacks(expected, "victim order");
      resident[victim] = next_line;
      tree = model_touch(tree, victim, 1'b0);
      if ($urandom_range(0, 1) == 1) begin
        int w;
        w = $urandom_range(0, CFG.l2_ways - 1);
        issue_read(resident[w], 4'b0001, RVM_POL_NORMAL);
        drain();
        tree = model_touch(tree, w, 1'b0);
      end
    end

    // victim search: a streaming miss leaves its reserved way as the tree's choice, so the
    // next miss takes the lowest way not held
    read_latency = 400;
    victim       = model_victim(tree);
    streamed     = line_in_set(Set, 60);
    issue_read(streamed, 4'hf, RVM_POL_STREAM);
    tree     = model_touch(tree, victim, 1'b1);
    fallback = victim == 0 ? 1 : 0;
    repeat (20) @(posedge clk);
    next_line = line_in_set(Set, 61);
    issue_read(next_line, 4'hf, RVM_POL_NORMAL);
    drain();
    read_latency = 40;
    expected = '{resident[victim], resident[fallback]};
    expect_writebacks(expected, "victim search with the tree's way held");
    resident[victim]   = streamed;
    resident[fallback] = next_line;
    writeback_set      = -1;
  endtask

  // maintenance sweeps: the slice takes no flit while busy, so no credit comes back a cycle later
  bit          sweep_was_busy;
  int unsigned maint_errors;

  always @(posedge clk) begin
    if (rst_n && sweep_was_busy && sweep_busy && req_credit) begin
      $display("error: a flit was taken during a maintenance sweep");
      errors++;
    end
    if (rst_n && events.maint_error) maint_errors++;
    sweep_was_busy <= rst_n && sweep_busy;
  end

  function automatic bit in_scope(input rvm_line_t line, input bit ranged, input rvm_line_t base,
                                  input rvm_line_t limit);
    return !ranged || (line >= base && line <= limit);
  endfunction

  task automatic run_sweep(input bit invalidate, input bit ranged, input rvm_line_t base,
                           input rvm_line_t limit);
    rvm_line_t   lines     [$];
    bit          resident  [rvm_line_t];
    int unsigned start;
    foreach (reference.image[line]) begin
      lines.push_back(line);
      resident[line] = way_of(line) >= 0;
    end
    @(negedge clk);
    sweep_cmd.invalidate = invalidate;
    sweep_cmd.ranged     = ranged;
    sweep_cmd.base       = base;
    sweep_cmd.limit      = limit;
    sweep_start          = 1'b1;
    @(negedge clk);
    sweep_start = 1'b0;
    if (!sweep_busy) begin
      $display("error: sweep_busy low in the cycle after sweep_start");
      errors++;
    end
    start = cycle;
    while (sweep_busy && cycle - start < 50000) @(negedge clk);
    if (sweep_busy) begin
      $display("error: maintenance sweep did not finish");
      errors++;
    end
    // every write-back has its response, so memory holds every line in scope
    foreach (lines[i]) begin
      rvm_line_t line;
      line = lines[i];
      if (in_scope(line, ranged, base, limit)) begin
        checks++;
        if (memory_line(line) != reference.get(line)) begin
          $display("error: line %h in scope differs in memory after the sweep", line);
          errors++;
        end
        if (invalidate && way_of(line) >= 0) begin
          $display("error: line %h still valid after an invalidating sweep", line);
          errors++;
        end
      end
      if (resident[line] && way_of(line) < 0 && !(invalidate && in_scope(line, ranged, base, limit)))
      begin
        $display("error: line %h lost by a sweep that did not cover it", line);
        errors++;
      end
    end
  endtask

  task automatic sweep_phase();
    rvm_line_t line;
    rvm_line_t base;
    rvm_line_t limit;

    // write back everything, lines stay valid
    random_phase(800, 4, 20);
    run_sweep(1'b0, 1'b0, '0, '0);
    random_phase(400, 4, 20);
    drain();

    // invalidate a range that holds resident and absent lines
    base  = line_in_set(0, 5);
    limit = line_in_set(2, 12);
    run_sweep(1'b1, 1'b1, base, limit);
    check_all_lines();

    // invalidate all while a fill is outstanding and new requests wait at the input
    random_phase(400, 4, 20);
    read_latency = 300;
    line = line_in_set(9, 70);
    issue_read(line, 4'hf, RVM_POL_NORMAL);
    repeat (20) @(posedge clk);
    fork
      run_sweep(1'b1, 1'b0, '0, '0);
      begin
        repeat (5) @(posedge clk);
        issue_read(line_in_set(9, 71), 4'hf, RVM_POL_NORMAL);
        issue_write(line_in_set(9, 72), 2'd1, '1, random_data(), RVM_POL_NORMAL);
      end
    join
    read_latency = 40;
    drain();
    if (way_of(line) >= 0) begin
      $display("error: line %h filled during an invalidating sweep is still valid", line);
      errors++;
    end
    check_all_lines();
    if (maint_errors != 0) begin
      $display("error: %0d maintenance errors counted without a fault", maint_errors);
      errors++;
    end
  endtask

  task automatic send_sysinv(input int unsigned src);
    rvm_req_flit_t flit;
    flit       = '0;
    flit.kind  = RVM_REQ_SYSINV;
    flit.src   = 4'(src);
    flit.scope = RVM_SCOPE_SYS;
    sysinv_pending[src]++;
    send(flit);
  endtask

  // writes that meet older reads in one miss: each read returns the line as it arrived
  task automatic order_phase();
    rvm_line_t   line;
    int unsigned reads_before;

    // read miss, then a partial write to the same sector before the fill
    line = line_in_set(40, 1);
    issue_read(line, 4'b0100, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    issue_write(line, 2'd2, 32'h0000_0003, random_data(), RVM_POL_NORMAL);
    issue_read(line, 4'b0100, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    drain();
    issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    drain();

    // a partial write opens the miss, reads join it, a second partial write follows them
    line = line_in_set(40, 2);
    issue_write(line, 2'd2, 32'h0000_0001, random_data(), RVM_POL_NORMAL);
    issue_read(line, 4'b0100, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    issue_read(line, 4'b0110, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    issue_write(line, 2'd2, 32'h0000_0003, random_data(), RVM_POL_NORMAL);
    issue_write(line, 2'd1, 32'h0000_f000, random_data(), RVM_POL_NORMAL);
    issue_read(line, 4'b0110, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    drain();

    // a write to a sector no older read waits on still merges, and a full-sector write waits too
    line = line_in_set(40, 3);
    issue_read(line, 4'b0001, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    issue_write(line, 2'd3, 32'h00ff_0000, random_data(), RVM_POL_NORMAL);
    issue_write(line, 2'd0, '1, random_data(), RVM_POL_NORMAL);
    issue_write(line, 2'd0, 32'h0000_00f0, random_data(), RVM_POL_UNCACHED);
    issue_read(line, 4'b1001, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    drain();

    // a load miss that copies buffered bytes returns them without a younger write
    write_latency = 400;
    line = line_in_set(40, 4);
    issue_write(line, 2'd1, 32'h0ff0_00ff, random_data(), RVM_POL_UNCACHED);
    repeat (20) @(posedge clk);
    issue_read(line, 4'b0010, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    issue_write(line, 2'd1, 32'h0000_ff00, random_data(), RVM_POL_UNCACHED);
    issue_read(line, 4'b0010, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    drain();
    write_latency = 20;
    repeat (500) @(posedge clk);

    // a full-sector write to a line that is not present never reads memory
    line = line_in_set(40, 5);
    reads_before = memory_reads;
    issue_write(line, 2'd1, '1, random_data(), RVM_POL_NORMAL);
    drain();
    repeat (50) @(posedge clk);
    if (memory_reads != reads_before) begin
      $display("error: full-sector write miss read memory %0d times", memory_reads - reads_before);
      errors++;
    end
    issue_read(line, 4'b0010, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    drain();
  endtask

  // write-back buffer commands take effect a cycle after the decision, so the pass right behind
  // sees them through the buffer's bypass. Each case counts the cycles in which it met that bypass
  int unsigned bypass_lookup;
  int unsigned bypass_forward;
  int unsigned bypass_replay;
  int unsigned bypass_alloc_pair;

  always @(posedge clk) begin
    if (rst_n && dut.t_valid && dut.wb_match && dut.u_wbuf.q_here[dut.wb_match_index]) begin
      bypass_lookup++;
      if (dut.mshr_cmd && dut.mshr_cmd_forward) bypass_forward++;
      if (dut.do_replay) bypass_replay++;
    end
    if (rst_n && dut.t_valid && dut.wb_cmd && dut.wb_cmd_alloc && dut.u_wbuf.q_valid
        && dut.u_wbuf.q_alloc) begin
      bypass_alloc_pair++;
    end
  end

  task automatic expect_bypass(input string what, input int unsigned count_start, input int unsigned count_now);
    if (count_now == count_start) begin
      $display("error: %s did not meet the write-back buffer bypass", what);
      errors++;
    end
  endtask

  task automatic wbuf_bypass_phase();
    localparam int unsigned Set = 44;
    rvm_line_t                   line;
    rvm_line_t                   resident[CFG.l2_ways];
    logic      [CFG.l2_ways-2:0] tree;
    int unsigned                 count_start;
    int unsigned                 pairs_before;
    int                          victim;

    // a load right behind an uncached store of its line copies the bytes of the waiting command
    for (int n = 0; n < 4; n++) begin
      count_start = bypass_forward;
      line   = line_in_set(Set - 1, 1 + n);
      issue_write(line, 2'(n), random_mask(), random_data(), RVM_POL_UNCACHED);
      issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
      drain();
      expect_bypass("load behind an uncached store", count_start, bypass_forward);
    end

    // a miss that evicts a dirty line, then a load of that line: the load meets the entry that the
    // eviction has just allocated and replays until the entry holds the line. Two more misses
    // then evict dirty lines in consecutive passes
    tree = '0;
    for (int w = 0; w < CFG.l2_ways; w++) begin
      resident[w] = line_in_set(Set, w + 1);
      issue_write(resident[w], 2'(w % 4), '1, random_data(), RVM_POL_NORMAL);
      drain();
      tree = model_touch(tree, w, 1'b0);
    end
    victim       = model_victim(tree);
    count_start       = bypass_replay;
    pairs_before = bypass_alloc_pair;
    issue_read(line_in_set(Set, 40), 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    issue_read(resident[victim], 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    drain();
    issue_read(line_in_set(Set, 41), 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    issue_read(line_in_set(Set, 42), 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_WG, 1'b1);
    drain();
    expect_bypass("load of a line evicted by the pass ahead", count_start, bypass_replay);
    expect_bypass("two evictions in a row", pairs_before, bypass_alloc_pair);
    foreach (resident[w]) issue_read(resident[w], 4'hf, RVM_POL_NORMAL);
    drain();

    // misses that evict dirty lines in consecutive passes take different entries
    pairs_before = bypass_alloc_pair;
    for (int n = 0; n < CFG.l2_ways; n++) begin
      issue_write(line_in_set(Set, 50 + n), 2'(n % 4), 32'h0000_00ff, random_data(),
                  RVM_POL_NORMAL);
    end
    drain();
    expect_bypass("partial-write misses in a row", pairs_before, bypass_alloc_pair);

    // a second write-through right behind the first meets its waiting entry and replays until
    // the write response. Replays ahead of it can shift its issue cycle, so up to eight lines
    // are tried. Then back-to-back uncached stores to several lines are sent while new
    // commands wait
    count_start = bypass_replay;
    for (int round = 0; round < 8 && bypass_replay == count_start; round++) begin
      line = line_in_set(Set - 2, 1 + round);
      issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b1);
      drain();
      for (int n = 0; n < 4; n++) begin
        issue_write(line, 2'(n), random_mask(), random_data(), RVM_POL_NORMAL, RVM_ERR_NONE,
                    1'b1);
      end
      drain();
      if (memory_line(line) != reference.get(line)) begin
        $display("error: write-throughs in a row not in memory");
        errors++;
      end
    end
    expect_bypass("write-through behind a write-through", count_start, bypass_replay);
    write_latency = 2;
    for (int n = 0; n < 24; n++) begin
      issue_write(line_in_set(Set - 3, 1 + n % 6), 2'($urandom_range(0, 3)), random_mask(),
                  random_data(), RVM_POL_UNCACHED);
    end
    drain();
    write_latency = 20;
    for (int n = 0; n < 6; n++) begin
      issue_read(line_in_set(Set - 3, 1 + n), 4'hf, RVM_POL_NORMAL);
      issue_read(line_in_set(Set - 1, 1 + n % 4), 4'hf, RVM_POL_NORMAL);
    end
    drain();
  endtask

  // the stager takes a finished miss a cycle before it reads the line rams, and learns the outcome
  // of the install pass a cycle after the update stage. The tag unit writes only changed sets.
  // Each case counts the cycles in which it met its hazard
  int unsigned stage_read_waits;
  int unsigned install_gap_passes;
  int unsigned late_outcomes;
  int unsigned lock_issue_allocs;
  int unsigned reserve_bypasses;
  int unsigned tag_writes;

  always @(posedge clk) begin
    if (rst_n && dut.u_mshr.u_fill.stage_reading && dut.u_mshr.merge_reading) stage_read_waits++;
    if (rst_n && dut.t_valid && dut.mshr_match && dut.u_mshr.u_fill.install_pass_done
        && dut.mshr_match_index == dut.u_mshr.stage_index) begin
      install_gap_passes++;
    end
    if (rst_n && dut.u_mshr.u_fill.install_pass_done
        && dut.u_mshr.u_fill.stage_state.name() != "STAGE_INSTALL") begin
      late_outcomes++;
    end
    if (rst_n && dut.init_done && dut.u_tag.ram_write_enable) tag_writes++;
    if (rst_n && dut.a_lock && dut.t_valid && dut.lock_alloc) lock_issue_allocs++;
    if (rst_n && dut.t_valid && dut.mshr_cmd && dut.mshr_cmd_alloc && dut.mshr_cmd_install
        && dut.tag_read && dut.tag_read_set == dut.t_set) begin
      reserve_bypasses++;
    end
  end

  task automatic expect_hazard(input string what, input int unsigned count_start,
                               input int unsigned count_now);
    if (count_now == count_start) begin
      $display("error: %s was not met", what);
      errors++;
    end
  endtask

  task automatic expect_tag_writes(input string what, input int unsigned expected);
    if (tag_writes != expected) begin
      $display("error: %s: %0d tag writes, expected %0d", what, tag_writes, expected);
      errors++;
    end
  endtask

  task automatic stager_phase();
    localparam int unsigned Set = 90;
    rvm_line_t   slow_line;
    rvm_line_t   line;
    int unsigned count_start;
    int unsigned reads_before;
    int unsigned writes_before;

    // a finished miss is taken while merges into another entry hold the line buffer, so its read
    // waits for a cycle without a merge read. The other entry waits for a slow sector meanwhile
    count_start = stage_read_waits;
    for (int round = 0; round < 8 && stage_read_waits == count_start; round++) begin
      slow_line    = line_in_set(Set, 1 + round);
      line         = line_in_set(Set + 1, 1 + round);
      reads_before = memory_reads;
      read_latency = 300;
      issue_write(slow_line, 2'd0, 32'h0000_00ff, random_data(), RVM_POL_NORMAL);
      while (memory_reads == reads_before) @(posedge clk);
      read_latency = 5;
      issue_read(line, 4'hf, RVM_POL_NORMAL);
      for (int n = 0; n < 60; n++) begin
        issue_write(slow_line, 2'(1 + n % 3), rvm_sector_be_t'(1) << (n % 32), random_data(),
                    RVM_POL_NORMAL);
      end
      read_latency = 40;
      drain();
      issue_read(slow_line, 4'hf, RVM_POL_NORMAL);
      issue_read(line, 4'hf, RVM_POL_NORMAL);
      drain();
    end
    expect_hazard("stager read behind merge reads", count_start, stage_read_waits);

    // a read of the other half of a line arrives right behind the install of the first half. In
    // the cycle before the stager sees the outcome it still matches the owned entry and replays.
    // It is sent while the stager reads the line, a few cycles apart from round to round
    count_start = install_gap_passes;
    for (int round = 0; round < 24 && install_gap_passes == count_start; round++) begin
      line = line_in_set(Set + 2, 1 + round);
      issue_read(line, 4'b0011, RVM_POL_NORMAL);
      while (!dut.u_mshr.u_fill.stage_reading) @(posedge clk);
      repeat (round % 6) @(posedge clk);
      issue_read(line, 4'b1100, RVM_POL_NORMAL);
      drain();
      issue_read(line, 4'hf, RVM_POL_NORMAL);
      drain();
    end
    expect_hazard("pass between an install and its outcome", count_start, install_gap_passes);

    // a system invalidation in the issue cycle of an install closes its entry, so the stager
    // finishes without the outcome, which then arrives while it is idle or holds the next entry
    count_start = late_outcomes;
    for (int round = 0; round < 32 && late_outcomes == count_start; round++) begin
      line = line_in_set(Set + 4, 1 + round);
      issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b1, RVM_SCOPE_DEV);
      while (!dut.u_mshr.pick_valid) @(posedge clk);
      repeat (round % 8) @(posedge clk);
      send_sysinv(round % 16);
      drain();
      issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b1, RVM_SCOPE_DEV);
      drain();
    end
    expect_hazard("install outcome after the stager finished", count_start, late_outcomes);

    // partial writes to resident lines back to back: lock passes are issued while the update
    // stage allocates the next lock, and each pass works on the line taken at its issue
    count_start = lock_issue_allocs;
    for (int round = 0; round < 4 && lock_issue_allocs == count_start; round++) begin
      for (int n = 0; n < 8; n++) issue_read(line_in_set(Set + 5, 1 + n), 4'hf, RVM_POL_NORMAL);
      drain();
      for (int n = 0; n < 32; n++) begin
        issue_write(line_in_set(Set + 5, 1 + n % 8), 2'($urandom_range(0, 3)),
                    32'h0000_0f0f << (4 * (n % 4)), random_data(), RVM_POL_NORMAL);
      end
      drain();
      for (int n = 0; n < 8; n++) issue_read(line_in_set(Set + 5, 1 + n), 4'hf, RVM_POL_NORMAL);
      drain();
    end
    expect_hazard("lock pass issued beside a lock allocation", count_start, lock_issue_allocs);

    // misses to one set back to back: the pass right behind a miss sees the way that the miss
    // reserved through the miss handler's own copy of the set, and takes another way
    count_start = reserve_bypasses;
    for (int round = 0; round < 4 && reserve_bypasses == count_start; round++) begin
      for (int n = 0; n < 12; n++) begin
        issue_read(line_in_set(Set + 6, 1 + 12 * round + n), 4'hf, RVM_POL_NORMAL);
      end
      drain();
      for (int n = 0; n < 12; n++) begin
        issue_read(line_in_set(Set + 6, 1 + 12 * round + n), 4'hf, RVM_POL_NORMAL);
      end
      drain();
    end
    expect_hazard("misses to one set back to back", count_start, reserve_bypasses);

    // hits change no tag entry and write no set, the first write to a clean sector writes one
    line = line_in_set(Set + 3, 1);
    issue_read(line, 4'hf, RVM_POL_NORMAL);
    drain();
    repeat (4) @(posedge clk);
    writes_before = tag_writes;
    for (int n = 0; n < 20; n++) issue_read(line, rvm_sector_mask_t'($urandom_range(1, 15)), RVM_POL_NORMAL);
    drain();
    expect_tag_writes("read hits", writes_before);
    issue_write(line, 2'd1, '1, random_data(), RVM_POL_NORMAL);
    drain();
    expect_tag_writes("first write to a clean sector", writes_before + 1);
    issue_write(line, 2'd1, '1, random_data(), RVM_POL_NORMAL);
    drain();
    expect_tag_writes("second write to a dirty sector", writes_before + 1);
    issue_read(line, 4'hf, RVM_POL_NORMAL);
    drain();
  endtask

  // fill beats with SLVERR or poison, write responses with errors
  task automatic memory_fault_phase();
    int unsigned start;
    rvm_line_t   line;
    rvm_line_t   victim;
    rvm_line_t   lost;

    line = line_in_set(20, 1);
    read_fault[line] = '0;
    read_fault[line][1] = 2'b01;
    read_fault[line][2] = 2'b10;
    expect_record(RVM_EV_AXI_READ, sector_addr(line, 1), 1'b0);
    expect_record(RVM_EV_POISON_READ, sector_addr(line, 2), 1'b0);
    issue_read(line, 4'hf, RVM_POL_NORMAL, 4'b0110);
    issue_read(line, 4'b0110, RVM_POL_NORMAL, 4'b0110);
    drain();
    check_records();
    issue_read(line, 4'hf, RVM_POL_NORMAL);
    drain();

    // bytes merged into a failed fill still reach memory
    line = line_in_set(20, 2);
    read_fault[line] = '0;
    read_fault[line][0] = 2'b01;
    expect_record(RVM_EV_AXI_READ, sector_addr(line, 0), 1'b0);
    issue_write(line, 2'd0, 32'h00ff_0f00, random_data(), RVM_POL_NORMAL);
    drain();
    repeat (200) @(posedge clk);
    check_records();
    issue_read(line, 4'hf, RVM_POL_NORMAL);
    drain();

    // a load miss while a partial uncached store waits for its write response returns the buffered bytes
    write_latency = 400;
    line = line_in_set(23, 1);
    issue_write(line, 2'd1, 32'h0ff0_00ff, random_data(), RVM_POL_UNCACHED);
    issue_write(line, 2'd3, '1, random_data(), RVM_POL_UNCACHED);
    drain();
    repeat (50) @(posedge clk);
    start = cycle;
    issue_read(line, 4'hf, RVM_POL_NORMAL);
    drain();
    issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_SYS);
    drain();
    if (cycle - start > 300) begin
      $display("error: loads waited %0d cycles for the write response instead of forwarding",
               cycle - start);
      errors++;
    end
    write_latency = 20;
    repeat (500) @(posedge clk);

    // a write-back that fails once is issued again
    victim = line_in_set(21, 1);
    write_faults[victim] = 1;
    expect_record(RVM_EV_AXI_WRITE, sector_addr(victim, 0), 1'b0);
    issue_write(victim, 2'd0, '1, random_data(), RVM_POL_NORMAL);
    drain();
    for (int t = 2; t < 40; t++)
      issue_write(line_in_set(21, t), 2'd1, '1, random_data(), RVM_POL_NORMAL);
    drain();
    repeat (300) @(posedge clk);
    check_records();
    issue_read(victim, 4'hf, RVM_POL_NORMAL);
    drain();

    // a write-back that fails three times is lost and memory keeps the old bytes
    lost = line_in_set(22, 1);
    write_faults[lost] = 3;
    expect_record(RVM_EV_AXI_WRITE, sector_addr(lost, 3), 1'b0);
    expect_record(RVM_EV_AXI_WRITE, sector_addr(lost, 3), 1'b0);
    expect_record(RVM_EV_LOST_WRITE, sector_addr(lost, 3), 1'b1);
    issue_write(lost, 2'd3, '1, random_data(), RVM_POL_NORMAL);
    drain();
    for (int t = 2; t < 40; t++)
      issue_write(line_in_set(22, t), 2'd1, '1, random_data(), RVM_POL_NORMAL);
    drain();
    repeat (600) @(posedge clk);
    check_records();
    reference.set(lost, memory_line(lost));
    issue_read(lost, 4'hf, RVM_POL_NORMAL);
    drain();
  endtask

  // write-through, system-scope loads and system invalidation
  task automatic system_phase();
    rvm_line_t        line;
    line_image_t      image;
    rvm_sector_data_t host;

    send_sysinv(3);
    drain();

    line = line_in_set(30, 1);
    issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b1);
    drain();
    issue_write(line, 2'd1, '1, random_data(), RVM_POL_NORMAL, RVM_ERR_NONE, 1'b1);
    issue_write(line, 2'd1, 32'h0000_ff00, random_data(), RVM_POL_NORMAL, RVM_ERR_NONE, 1'b1);
    drain();
    image = memory_line(line);
    if (image != reference.get(line)) begin
      $display("error: write-through not in memory at its acknowledgment");
      errors++;
    end
    issue_write(line, 2'd2, 32'h0f0f_0000, random_data(), RVM_POL_NORMAL, RVM_ERR_NONE, 1'b1);
    issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b1, RVM_SCOPE_SYS);
    drain();

    // a write from outside the subsystem is seen after the invalidation
    host = random_data();
    image = memory_line(line);
    image[256*2+:256] = host;
    memory[line] = image;
    reference.set(line, image);
    send_sysinv(5);
    send_sysinv(6);
    drain();
    issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b1);
    drain();

    // an invalidation racing a system-shared fill closes the miss, so a later load sees the host bytes
    line = line_in_set(31, 1);
    issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b1, RVM_SCOPE_DEV);
    while (beats.size() == 0) @(posedge clk);
    host = random_data();
    image = memory_line(line);
    image[256*0+:256] = host;
    memory[line] = image;
    send_sysinv(7);
    drain();
    reference.set(line, image);
    issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b1, RVM_SCOPE_WG);
    drain();

    // a write-through that fails three times is acknowledged with an error
    line = line_in_set(30, 2);
    write_faults[line] = 3;
    expect_record(RVM_EV_AXI_WRITE, sector_addr(line, 0), 1'b0);
    expect_record(RVM_EV_AXI_WRITE, sector_addr(line, 0), 1'b0);
    expect_record(RVM_EV_AXI_WRITE, sector_addr(line, 0), 1'b0);
    issue_write(line, 2'd0, '1, random_data(), RVM_POL_NORMAL, RVM_ERR_WRITE, 1'b1);
    drain();
    check_records();
    reference.set(line, memory_line(line));
    issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b1, RVM_SCOPE_SYS);
    drain();

    // atomics to a system-shared line: memory holds each result when it is answered, and a
    // write that fails three times answers the atomic with a write error
    line = line_in_set(32, 1);
    issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b1);
    drain();
    for (int n = 0; n < 6; n++) begin
      issue_atomic(line, 2'(n % 4), RVM_AMO_ADD, n % 2 == 0, 2'b11, '{3'd2, 3'd4},
                   random_data(), 1'b1);
      drain();
      if (memory_line(line) != reference.get(line)) begin
        $display("error: system-shared atomic %0d not in memory at its response", n);
        errors++;
      end
    end
    for (int n = 0; n < 8; n++) begin
      issue_atomic(line, 2'(n % 2), RVM_AMO_XOR, 1'b1, 2'b01, '{3'd0, 3'(2 * (n % 4))},
                   random_data(), 1'b1);
    end
    issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b1, RVM_SCOPE_SYS);
    drain();
    if (memory_line(line) != reference.get(line)) begin
      $display("error: system-shared atomics in a row not in memory");
      errors++;
    end
    write_faults[line] = 3;
    expect_record(RVM_EV_AXI_WRITE, sector_addr(line, 3), 1'b0);
    expect_record(RVM_EV_AXI_WRITE, sector_addr(line, 3), 1'b0);
    expect_record(RVM_EV_AXI_WRITE, sector_addr(line, 3), 1'b0);
    issue_atomic(line, 2'd3, RVM_AMO_OR, 1'b1, 2'b01, '{3'd0, 3'd6}, random_data(), 1'b1,
                 RVM_ERR_WRITE);
    drain();
    check_records();
    reference.set(line, memory_line(line));
    send_sysinv(2);
    drain();
    issue_read(line, 4'hf, RVM_POL_NORMAL, '0, 1'b1, RVM_SCOPE_SYS);
    drain();
  endtask

  // reset in the middle of traffic: everything in flight is dropped, memory keeps what was answered
  bit abort;

  task automatic reset_phase();
    rvm_req_flit_t flit;
    abort = 1'b0;
    scrub_interval = 16'd1;
    fork
      random_phase(100000, 4, 20);
      begin
        repeat (1500) @(posedge clk);
        abort = 1'b1;
      end
    join
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    foreach (reads[i]) reads[i] = null;
    foreach (writes[i]) writes[i] = null;
    foreach (sysinv_pending[i]) sysinv_pending[i] = 0;
    line_reads.delete();
    line_writes.delete();
    send_queue.delete();
    beats.delete();
    bresps.delete();
    write_burst.delete();
    write_line_busy.delete();
    expected_records.delete();
    reference.image = memory;
    reference.history.delete();
    abort                    = 1'b0;

    // the first request is offered in the first cycle after reset
    flit                     = '0;
    flit.kind                = RVM_REQ_WRITE;
    flit.warp                = 6'd47;
    flit.line                = line_in_set(5, 7);
    flit.sector              = 2'd2;
    flit.byte_mask           = '1;
    flit.data                = random_data();
    flit.policy              = RVM_POL_NORMAL;
    writes[47]               = new();
    writes[47].kind          = RVM_REQ_WRITE;
    writes[47].line          = flit.line;
    writes[47].expect_status = RVM_ERR_NONE;
    line_writes[flit.line]   = 1;
    reference.write(flit.line, flit.sector, flit.byte_mask, flit.data);
    send_queue.push_back(flit);
    rst_n <= 1'b1;
    while (!init_done) @(posedge clk);
    drain();
    random_phase(1500, 4, 20);
    scrub_interval = '0;
  endtask

  // single-lane atomics to one word, back to back: each one after the first must enter the atomic
  // unit behind the one ahead, so a stream of n takes about n cycles
  int unsigned skipped_reads;
  int unsigned chained_replays;
  int unsigned squashed_replays;

  always @(posedge clk) begin
    if (!rst_n) begin
      skipped_reads    <= 0;
      chained_replays  <= 0;
      squashed_replays <= 0;
    end else begin
      if (dut.t_next_valid && dut.t_next.op == rvm_l2_pkg::DOP_ATOMIC && !dut.t_next.access) skipped_reads++;
      if (dut.replay_issue && dut.replay_behind) chained_replays++;
      if (dut.replay_squash) squashed_replays++;
    end
  end

  task automatic hot_stream(input string what, input rvm_line_t line, input logic [1:0] sector,
                            input rvm_amo_e op, input bit wide, input logic [2:0] word,
                            input int unsigned count, input int unsigned allowance);
    int unsigned start;
    int unsigned elapsed;
    int unsigned skipped_start;
    logic [1:0][2:0] words;
    words = {3'd0, word};
    skipped_start = skipped_reads;
    start = cycle;
    for (int n = 0; n < count; n++) begin
      rvm_sector_data_t data;
      data = '0;
      unique case (op)
        RVM_AMO_FADD: data[31:0] = n % 3 == 0 ? 32'h3F80_0000 : 32'h4000_0000;
        RVM_AMO_CAS: begin
          line_image_t image;
          logic [63:0] current;
          image   = reference.get(line);
          current = wide ? image[256*sector+32*word+:64] : {32'h0, image[256*sector+32*word+:32]};
          // a compare that matches in two of three cases
          data[64+:64] = n % 3 == 2 ? ~current : current;
          data[63:0]   = current + 64'd3;
        end
        default: data[63:0] = 64'(n + 1);
      endcase
      issue_atomic(line, sector, op, wide, 2'b01, words, data);
    end
    drain();
    elapsed = cycle - start;
    $display("hot word %s: %0d atomics in %0d cycles, %0d without an array read", what, count,
             elapsed, skipped_reads - skipped_start);
    if (elapsed > count + allowance) begin
      $display("error: hot word %s: %0d atomics took %0d cycles, allowed %0d", what, count,
               elapsed, count + allowance);
      errors++;
    end
  endtask

  task automatic hot_word_phase();
    localparam int unsigned Set = 52;
    localparam int unsigned Count = 400;
    rvm_line_t line;
    rvm_line_t cold;
    rvm_line_t other;
    int unsigned chained_start;

    // resident word, 64-bit add, 32-bit add, fp32 add and compare-and-swap
    line = line_in_set(Set, 1);
    issue_atomic(line, 2'd1, RVM_AMO_ADD, 1'b1, 2'b01, {3'd0, 3'd2}, '0);
    drain();
    hot_stream("add64", line, 2'd1, RVM_AMO_ADD, 1'b1, 3'd2, Count, 40);
    hot_stream("add32", line, 2'd1, RVM_AMO_ADD, 1'b0, 3'd3, Count, 40);
    // a normal start value keeps the fp32 sums exact in the reference
    issue_atomic(line, 2'd1, RVM_AMO_EXCH, 1'b0, 2'b01, {3'd0, 3'd5}, 256'h4120_0000);
    hot_stream("fadd", line, 2'd1, RVM_AMO_FADD, 1'b0, 3'd5, Count, 40);
    hot_stream("cas64", line, 2'd1, RVM_AMO_CAS, 1'b1, 3'd2, Count, 40);

    // the first atomic misses and the rest wait in the replay queue, which then issues them back
    // to back behind each other
    cold = line_in_set(Set, 2);
    chained_start = chained_replays;
    hot_stream("from a miss", cold, 2'd3, RVM_AMO_ADD, 1'b1, 3'd4, Count, 200);
    if (chained_replays == chained_start) begin
      $display("error: hot word from a miss: no replay issued behind the head");
      errors++;
    end

    // other sectors, two-lane atomics, a load and a store of the line in the middle of the stream
    for (int n = 0; n < 300; n++) begin
      unique case ($urandom_range(0, 9))
        0: issue_read(line, 4'b0010, RVM_POL_NORMAL, '0, 1'b0, RVM_SCOPE_DEV, 1'b1);
        1: issue_write(line, 2'd1, 32'h0000_0f00, random_data(), RVM_POL_NORMAL);
        2: random_atomic(line);
        3: issue_atomic(line, 2'd0, RVM_AMO_ADD, 1'b1, 2'b01, {3'd0, 3'd2}, 256'd5);
        default: issue_atomic(line, 2'd1, RVM_AMO_ADD, 1'b1, 2'b01, {3'd0, 3'd2}, 256'd1);
      endcase
    end
    drain();

    // The array still shows the last read in a follower's result stage. Here that read met a
    // double-bit error on another line, which must not poison the follower.
    other = line_in_set(Set + 1, 1);
    issue_read(other, 4'hf, RVM_POL_NORMAL);
    drain();
    flip_data(other, 1, 11);
    flip_data(other, 1, 12);
    expect_record(RVM_EV_ECC_DOUBLE, sector_addr(other, 1), 1'b0);
    issue_atomic(line, 2'd1, RVM_AMO_ADD, 1'b1, 2'b01, {3'd0, 3'd2}, 256'd1);
    issue_read(other, 4'b0010, RVM_POL_NORMAL, 4'b0010);
    for (int n = 0; n < 4; n++) begin
      issue_atomic(line, 2'd1, RVM_AMO_ADD, 1'b1, 2'b01, {3'd0, 3'd2}, 256'd1);
    end
    drain();
    check_records();
    $display("hot word: %0d replays issued behind the head, %0d squashed", chained_replays,
             squashed_replays);
  endtask

`include "rvm_l2_timing_tests.svh"
`include "rvm_l2_gap_tests.svh"
`include "rvm_l2_wbuf_window_tests.svh"
`include "rvm_l2_wait_tests.svh"
`include "rvm_l2_replay_wait_tests.svh"

  task automatic check_all_lines();
    rvm_line_t lines[$];
    foreach (reference.image[line]) lines.push_back(line);
    foreach (lines[i]) begin
      while (!line_ready(lines[i], 1'b1)) @(posedge clk);
      issue_read(lines[i], 4'hf, RVM_POL_NORMAL);
    end
    drain();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    reference        = new();
    errors           = 0;
    checks           = 0;
    read_latency     = 40;
    write_latency    = 20;
    write_error_rate = 0;
    sweep_start      = 1'b0;
    sweep_cmd        = '0;
    scrub_interval   = '0;
    rst_n            = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (!init_done) @(posedge clk);

    // directed: miss, hit, full write, partial write, partial write miss
    issue_read(line_in_set(3, 1), 4'hf, RVM_POL_NORMAL);
    drain();
    issue_read(line_in_set(3, 1), 4'b0101, RVM_POL_NORMAL);
    issue_write(line_in_set(3, 1), 2'd1, '1, random_data(), RVM_POL_NORMAL);
    issue_write(line_in_set(3, 1), 2'd2, 32'h0000_ff0f, random_data(), RVM_POL_NORMAL);
    drain();
    issue_read(line_in_set(3, 1), 4'hf, RVM_POL_NORMAL);
    issue_write(line_in_set(4, 2), 2'd0, 32'h00ff_00f0, random_data(), RVM_POL_NORMAL);
    issue_write(line_in_set(4, 2), 2'd0, 32'h0f00_0000, random_data(), RVM_POL_NORMAL);
    issue_write(line_in_set(4, 3), 2'd3, '1, random_data(), RVM_POL_NORMAL);
    drain();
    issue_read(line_in_set(4, 2), 4'hf, RVM_POL_NORMAL);
    issue_read(line_in_set(4, 3), 4'hf, RVM_POL_NORMAL);
    drain();
    $display("directed phase done: %0d checks, %0d errors", checks, errors);
    order_phase();
    $display("order phase done: %0d checks, %0d errors", checks, errors);
    ecc_phase();
    $display("ecc phase done: %0d checks, %0d errors", checks, errors);
    rmw_tag_phase();
    $display("read-modify-write tag phase done: %0d checks, %0d errors", checks, errors);
    victim_phase();
    $display("victim phase done: %0d checks, %0d errors", checks, errors);
    memory_fault_phase();
    $display("memory fault phase done: %0d checks, %0d errors", checks, errors);
    wbuf_bypass_phase();
    $display("write-back buffer bypass phase done: %0d checks, %0d errors", checks, errors);
    stager_phase();
    $display("stager phase done: %0d checks, %0d errors", checks, errors);
    system_phase();
    $display("system phase done: %0d checks, %0d errors", checks, errors);
    scrub_phase();
    $display("scrub phase done: %0d checks, %0d errors", checks, errors);
    wbuf_merge_phase();
    $display("write-back buffer merge phase done: %0d checks, %0d errors", checks, errors);
    scrub_progress_phase();
    $display("scrub progress phase done: %0d checks, %0d errors", checks, errors);
    hot_word_phase();
    $display("hot word phase done: %0d checks, %0d errors", checks, errors);
    late_command_phase();
    $display("late command phase done: %0d checks, %0d errors", checks, errors);
    store_rate_phase();
    $display("same-line store phase done: %0d checks, %0d errors", checks, errors);
    correct_race_phase();
    $display("correction race phase done: %0d checks, %0d errors", checks, errors);
    correct_keep_phase();
    $display("correction keep phase done: %0d checks, %0d errors", checks, errors);
    correct_refill_phase();
    $display("correction refill phase done: %0d checks, %0d errors", checks, errors);
    lru_behind_phase();
    $display("tree behind phase done: %0d checks, %0d errors", checks, errors);
    evict_read_phase();
    $display("evict and read phase done: %0d checks, %0d errors", checks, errors);
    evict_pair_phase();
    $display("eviction pair phase done: %0d checks, %0d errors", checks, errors);
    wbuf_window_phase();
    $display("write-back buffer window phase done: %0d checks, %0d errors", checks, errors);
    stuck_tag_phase();
    $display("stuck tag bit phase done: %0d checks, %0d errors", checks, errors);
    scrub_store_race_phase();
    $display("scrub store race phase done: %0d checks, %0d errors", checks, errors);
    atomic_correction_phase();
    $display("atomic correction phase done: %0d checks, %0d errors", checks, errors);
    double_correction_phase();
    $display("double correction phase done: %0d checks, %0d errors", checks, errors);
    evicted_correction_phase();
    $display("evicted correction phase done: %0d checks, %0d errors", checks, errors);
    full_table_phase();
    $display("full lock table phase done: %0d checks, %0d errors", checks, errors);
    atomic_behind_lock_phase();
    $display("atomic behind lock phase done: %0d checks, %0d errors", checks, errors);
    load_behind_lock_phase();
    $display("load behind lock phase done: %0d checks, %0d errors", checks, errors);
    second_flip_phase();
    $display("second flip phase done: %0d checks, %0d errors", checks, errors);
    scrub_full_table_phase();
    $display("scrub full table phase done: %0d checks, %0d errors", checks, errors);
    lock_drop_phase();
    $display("lock drop phase done: %0d checks, %0d errors", checks, errors);
    fill_pick_phase();
    $display("present fill and pick merge phase done: %0d checks, %0d errors", checks, errors);
    amo_error_phase();
    $display("atomic error phase done: %0d checks, %0d errors", checks, errors);
    contain_phase();
    $display("atomic containment phase done: %0d checks, %0d errors", checks, errors);

    // random traffic with eviction pressure in a few sets
    random_phase(4000, 2, 24);
    $display("random phase 1 done: %0d checks, %0d errors", checks, errors);
    random_phase(4000, 16, 20);
    $display("random phase 2 done: %0d checks, %0d errors", checks, errors);
    // fresh lines, because a page does not change between system-shared and not
    random_phase(3000, 1, 4, 1'b1, 101);
    $display("random phase 3 done: %0d checks, %0d errors", checks, errors);
    random_phase(3000, 2, 20, 1'b1, 201);
    $display("random phase 4 done: %0d checks, %0d errors", checks, errors);
    // loads, stores and atomics of one line in flight together
    random_phase(3000, 1, 3, 1'b0, 301, 1'b1);
    random_phase(3000, 2, 20, 1'b0, 401, 1'b1);
    $display("racing phase done: %0d checks, %0d errors", checks, errors);
    check_all_lines();
    reset_phase();
    $display("reset phase done: %0d checks, %0d errors", checks, errors);
    check_all_lines();
    sweep_phase();
    $display("sweep phase done: %0d checks, %0d errors", checks, errors);
    fill_error_phase();
    $display("fill error phase done: %0d checks, %0d errors", checks, errors);
    stream_phase();
    $display("stream phase done: %0d checks, %0d errors", checks, errors);
    merge_stream_phase();
    $display("merge stream phase done: %0d checks, %0d errors", checks, errors);
    kept_stream_phase();
    $display("kept stream phase done: %0d checks, %0d errors", checks, errors);
    atomic_stream_phase();
    $display("atomic stream phase done: %0d checks, %0d errors", checks, errors);
    wbuf_wait_phase();
    $display("write-back entry wait phase done: %0d checks, %0d errors", checks, errors);
    atomic_scrub_phase();
    $display("atomic scrub phase done: %0d checks, %0d errors", checks, errors);
    replay_wait_phase();
    $display("replay wait phase done: %0d checks, %0d errors", checks, errors);

    $display(
        "l2 slice test: %0d checks, %0d errors, %0d cycles, %0d memory reads, %0d memory writes",
        checks, errors, cycle, memory_reads, memory_writes);
    if (errors == 0 && checks > 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

  initial begin
    #(64'd10 * 64'd2000000);
    $display("error: ", "watchdog: test did not finish");
    $display("0 passed, 1 failed");
    $finish;
  end

endmodule
