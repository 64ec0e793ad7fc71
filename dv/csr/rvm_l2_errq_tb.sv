module rvm_l2_errq_tb #(
    parameter int unsigned Sources = 4
);
  import rvm_pkg::*;

  localparam int unsigned Depth = 8;
  localparam int unsigned Reserve = 3;
  localparam int unsigned Cycles = 40000;
  localparam int unsigned Watchdog = Cycles + 2000;

  logic                               clk;
  logic                               rst_n;
  logic          [Sources-1:0]        rec_valid;
  rvm_err_rec_t  [Sources-1:0]        rec;
  logic          [Sources-1:0]        rec_room;
  rvm_err_drop_t                      dropped;
  logic                               err_valid;
  logic                               err_ready;
  rvm_err_rec_t                       err;

  rvm_l2_errq #(
      .SOURCES(Sources),
      .DEPTH  (Depth)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .rec_valid(rec_valid),
      .rec      (rec),
      .rec_room (rec_room),
      .dropped  (dropped),
      .err_valid(err_valid),
      .err_ready(err_ready),
      .err      (err)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // reference: per-source queues of the record numbers accepted and not yet loaded into the output
  int unsigned  sent         [Sources];
  int unsigned  expected     [Sources][$];
  int unsigned  delivered;
  int unsigned  delivered_from [Sources];
  int unsigned  lost_expected;
  int unsigned  lost_seen;
  int unsigned  errors;
  int unsigned  cycle;
  int unsigned  ready_percent;
  int unsigned  valid_percent;
  int unsigned  stall_run;
  int unsigned  longest_stall;
  int unsigned  full_cycles;
  bit           load_pending;
  logic [Reserve-1:0] room_seen [Sources];
  int unsigned  loadable     [Sources];
  bit           last_valid;
  rvm_err_rec_t last_err;
  // the urgent register: an uncontained record that met a full queue
  bit           urgent_valid;
  rvm_err_rec_t urgent;
  bit           urgent_shown;
  rvm_err_rec_t urgent_shown_rec;
  int unsigned  urgent_delivered;

  function automatic rvm_err_rec_t make_record(int unsigned source, int unsigned number);
    rvm_err_rec_t record;
    record            = '0;
    record.event_type = RVM_EV_AXI_READ;
    record.unit       = RVM_UNIT_SLICE;
    record.index      = 4'(source);
    record.addr       = RVM_ADDR_W'(number);
    record.syndrome   = 8'(number * 7 + source);
    // writes that no warp waits for come from the last two sources
    if (source + 2 >= Sources && (number * 13 + source) % 5 == 0) begin
      record.event_type  = RVM_EV_LOST_WRITE;
      record.uncontained = 1'b1;
    end
    return record;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 10) $display("errq: cycle %0d: %s", cycle, message);
  endtask

  // stimulus on the falling edge
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n     = 1'b0;
    rec_valid = '0;
    rec       = '0;
    err_ready = 1'b0;
    for (int i = 0; i < Sources; i++) begin
      sent[i]      = 0;
      delivered_from[i] = 0;
      loadable[i]  = 0;
      room_seen[i] = '1;
    end
    delivered     = 0;
    lost_expected = 0;
    lost_seen     = 0;
    errors        = 0;
    cycle         = 0;
    longest_stall = 0;
    stall_run     = 0;
    full_cycles   = 0;
    load_pending  = 1'b0;
    last_valid    = 1'b0;
    last_err      = '0;
    urgent_valid  = 1'b0;
    urgent        = '0;
    urgent_shown  = 1'b0;
    urgent_shown_rec = '0;
    urgent_delivered = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // phases of heavy, toggling and light backpressure
    while (cycle < Cycles) begin
      @(negedge clk);
      unique case ((cycle / 2000) % 3)
        0: ready_percent = 5;
        1: ready_percent = 50;
        default: ready_percent = 95;
      endcase
      valid_percent = ((cycle / 5000) % 2 == 0) ? 30 : 5;
      err_ready = ($urandom % 100) < ready_percent;
      // the last two sources ignore room like beats of reads and writes already issued, the others
      // stop within Reserve cycles of losing it, as the tag pipeline does
      for (int i = 0; i < Sources; i++) begin
        room_seen[i] = {room_seen[i][Reserve-2:0], rec_room[i]};
        rec_valid[i] = ($urandom % 100) < valid_percent;
        if (i < Sources - 2 && room_seen[i] == '0) rec_valid[i] = 1'b0;
        rec[i] = make_record(i, sent[i]);
        if (rec_valid[i]) sent[i]++;
      end
    end

    @(negedge clk);
    rec_valid = '0;
    err_ready = 1'b1;
    repeat (Sources * Depth + 8) @(negedge clk);

    for (int i = 0; i < Sources; i++) begin
      if (expected[i].size() != 0) begin
        fail($sformatf("source %0d: %0d accepted records never delivered", i, expected[i].size()));
      end
      if (delivered_from[i] == 0) fail($sformatf("source %0d: no record delivered", i));
    end
    if (lost_seen != lost_expected) fail($sformatf("drop count %0d, expected %0d", lost_seen, lost_expected));
    if (longest_stall < 2 * Depth) fail("the output never stalled long enough to fill a queue");
    if (full_cycles == 0) fail("no source queue was ever full");
    if (lost_expected == 0) fail("no record was ever dropped");
    if (urgent_delivered == 0) fail("no uncontained record met a full queue");
    if (urgent_valid) fail("an uncontained record was never delivered");
    $display("errq: %0d records delivered, %0d dropped, %0d uncontained past a full queue, longest stall %0d cycles",
             delivered, lost_expected, urgent_delivered, longest_stall);
    if (errors == 0) $display("errq: 1 passed, 0 failed");
    else $display("errq: 0 passed, 1 failed (%0d errors)", errors);
    $finish;
  end

  // checks on the rising edge, with the values from before it
  always @(posedge clk) begin
    if (rst_n) begin
      int unsigned drops;
      cycle++;
      if (cycle > Watchdog) begin
        $display("errq: watchdog expired");
        $display("errq: 0 passed, 1 failed (watchdog)");
        $finish;
      end

      // the output register loads after an empty or accepted cycle and holds otherwise
      if (load_pending && urgent_shown) begin
        if (!err_valid || err != urgent_shown_rec) fail("urgent record not shown next");
        else urgent_delivered++;
      end else if (load_pending) begin
        if (err_valid) begin
          if (err.index >= Sources || expected[err.index].size() == 0) begin
            fail($sformatf("record of source %0d not expected", err.index));
          end else if (err.addr != RVM_ADDR_W'(expected[err.index][0])
                       || err != make_record(err.index, expected[err.index][0])) begin
            fail($sformatf("source %0d: record %0d shown, %0d expected", err.index, err.addr,
                           expected[err.index][0]));
            void'(expected[err.index].pop_front());
          end else begin
            void'(expected[err.index].pop_front());
            delivered_from[err.index]++;
          end
        end else begin
          for (int i = 0; i < Sources; i++) begin
            if (loadable[i] != 0) fail($sformatf("source %0d waits, output left empty", i));
          end
        end
      end else if (err_valid != last_valid || err != last_err) begin
        fail("output changed while stalled");
      end

      // room and drops, against the queue fill before this edge. the urgent record loads ahead of
      // the queues, and only an empty urgent register takes a new one
      drops = 0;
      urgent_shown = (!err_valid || err_ready) && urgent_valid;
      if (urgent_shown) urgent_shown_rec = urgent;
      for (int i = 0; i < Sources; i++) loadable[i] = urgent_valid ? 0 : expected[i].size();
      begin
        bit taken;
        taken = 1'b0;
        for (int i = 0; i < Sources; i++) begin
          if (rec_room[i] != (expected[i].size() + Reserve < Depth)) begin
            fail($sformatf("source %0d: room %0b with %0d queued", i, rec_room[i], expected[i].size()));
          end
          if (expected[i].size() == Depth) full_cycles++;
          if (rec_valid[i]) begin
            if (expected[i].size() != Depth) begin
              expected[i].push_back(int'(rec[i].addr));
            end else if (rec[i].uncontained && !urgent_valid && !taken) begin
              taken  = 1'b1;
              urgent = rec[i];
            end else begin
              drops++;
            end
          end
        end
        if (urgent_shown) urgent_valid = 1'b0;
        if (taken) urgent_valid = 1'b1;
      end
      if (dropped != RVM_ERR_DROP_W'(drops)) fail($sformatf("dropped %0d, expected %0d", dropped, drops));
      lost_expected += drops;
      lost_seen += dropped;

      if (err_valid && err_ready) delivered++;
      load_pending = !err_valid || err_ready;
      last_valid   = err_valid;
      last_err     = err;

      if (err_valid && !err_ready) stall_run++;
      else stall_run = 0;
      if (stall_run > longest_stall) longest_stall = stall_run;
    end
  end

endmodule
