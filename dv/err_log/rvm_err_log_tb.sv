module rvm_err_log_tb;
  import rvm_pkg::*;

  localparam int unsigned Sources = 32;
  localparam int unsigned LostW = $clog2(Sources * ((1 << RVM_ERR_DROP_W) - 1) + 1);
  localparam int unsigned Watchdog = 100_000;
  localparam int unsigned LostDelay = 3;

  logic                        clk;
  logic                        rst_n;
  logic          [Sources-1:0] in_valid;
  logic          [Sources-1:0] in_ready;
  rvm_err_rec_t                in_rec      [Sources];
  rvm_err_drop_t               in_dropped  [Sources];
  logic                        out_valid;
  logic                        out_ready;
  rvm_err_rec_t                out_rec;
  logic          [  LostW-1:0] lost;

  rvm_err_log #(
      .SOURCES(Sources)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_ready  (in_ready),
      .in_rec    (in_rec),
      .in_dropped(in_dropped),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_rec   (out_rec),
      .lost      (lost)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // stimulus settings of the running phase
  int unsigned goal           [Sources];
  int unsigned offer_percent;
  int unsigned ready_percent;
  int unsigned drop_percent;

  // scoreboard
  int unsigned sent           [Sources];
  int unsigned received       [Sources];
  int unsigned lost_history   [LostDelay];
  int unsigned lost_known;
  int unsigned cycle;
  int unsigned delivered;
  int unsigned checks;
  int unsigned errors;

  // source and number number ride in the address, the syndrome is a check on both
  function automatic rvm_err_rec_t record_of(int unsigned source, int unsigned number);
    rvm_err_rec_t record;
    record            = '0;
    record.event_type = rvm_event_e'(4'd1 + (source + number) % 11);
    record.unit       = (source < Sources / 2) ? RVM_UNIT_L1 : RVM_UNIT_SLICE;
    record.index      = 4'(source);
    record.addr       = rvm_addr_t'({8'(source), 24'(number), 8'hA5});
    record.syndrome   = 8'((source * 37 + number * 11) ^ (number >> 8));
    return record;
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 10) $display("err_log: cycle %0d: %s", cycle, message);
    end
  endfunction

  // one process samples before the edge and drives after it
  always @(posedge clk) begin
    int unsigned dropped_sum;
    cycle++;
    if (!rst_n) begin
      in_valid   <= '0;
      out_ready  <= 1'b0;
      lost_known = 0;
      for (int s = 0; s < Sources; s++) in_dropped[s] <= '0;
    end else begin
      if (out_valid && out_ready) begin
        int unsigned source;
        int unsigned number;
        source   = int'(out_rec.addr[39:32]);
        number = int'(out_rec.addr[31:8]);
        delivered++;
        if (source >= Sources) begin
          check(1'b0, $sformatf("record of unknown source %0d", source));
        end else begin
          check(number == received[source], $sformatf(
                "source %0d: record %0d out of order, %0d expected", source, number,
                received[source]));
          check(out_rec == record_of(source, number), $sformatf(
                "source %0d: record %0d corrupted", source, number));
          received[source] = number + 1;
        end
      end

      for (int s = 0; s < Sources; s++) begin
        if (in_valid[s] && in_ready[s]) sent[s]++;
        if (!in_valid[s] || in_ready[s]) begin
          if (sent[s] < goal[s] && $urandom_range(99) < offer_percent) begin
            in_valid[s] <= 1'b1;
            in_rec[s]   <= record_of(s, sent[s]);
          end else begin
            in_valid[s] <= 1'b0;
          end
        end
      end

      out_ready <= $urandom_range(99) < ready_percent;

      // the count of lost records follows the drops by three edges
      if (lost_known >= LostDelay) begin
        check(int'(lost) == lost_history[LostDelay-1], $sformatf(
              "lost %0d, %0d dropped", lost, lost_history[LostDelay-1]));
      end
      dropped_sum = 0;
      for (int s = 0; s < Sources; s++) begin
        rvm_err_drop_t drop;
        drop = ($urandom_range(99) < drop_percent) ? RVM_ERR_DROP_W'($urandom_range(3)) : '0;
        in_dropped[s] <= drop;
        dropped_sum += drop;
      end
      for (int i = LostDelay - 1; i > 0; i--) lost_history[i] = lost_history[i-1];
      lost_history[0] = dropped_sum;
      if (lost_known < LostDelay) lost_known++;
    end
  end

  function automatic bit all_received();
    for (int s = 0; s < Sources; s++) begin
      if (received[s] != goal[s]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // every source makes its records, the phase ends when all have arrived
  task automatic run_phase(string name, int unsigned first, int unsigned last, int unsigned count,
                           int unsigned offer, int unsigned ready, output int unsigned cycles);
    int unsigned start;
    for (int s = 0; s < Sources; s++) begin
      goal[s] = (s >= first && s <= last) ? sent[s] + count : sent[s];
    end
    offer_percent = offer;
    ready_percent = ready;
    start = cycle;
    while (!all_received() && cycle - start < Watchdog) @(posedge clk);
    cycles = cycle - start;
    check(all_received(), $sformatf("%s: records missing after %0d cycles", name, cycles));
    offer_percent = 0;
    repeat (4) @(posedge clk);
    check(in_valid == '0 && !out_valid, $sformatf("%s: not idle at the end", name));
    $display("err_log: %s, %0d records in %0d cycles", name, (last - first + 1) * count, cycles);
  endtask

  initial begin
    int unsigned seed;
    int unsigned cycles;
    int unsigned busy_delivered;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int s = 0; s < Sources; s++) begin
      goal[s]     = 0;
      sent[s]     = 0;
      received[s] = 0;
    end
    offer_percent = 0;
    ready_percent = 0;
    drop_percent  = 10;
    rst_n         = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    run_phase("random", 0, Sources - 1, 300, 40, 70, cycles);
    run_phase("backpressure", 0, Sources - 1, 100, 90, 5, cycles);
    run_phase("sparse", 0, Sources - 1, 50, 3, 100, cycles);

    // one source alone keeps one record per cycle
    run_phase("one source", 7, 7, 1000, 100, 100, cycles);
    check(cycles <= 1000 + 6, $sformatf("one source: 1000 records took %0d cycles", cycles));

    // every source at once keeps the output busy
    busy_delivered = delivered;
    run_phase("all sources", 0, Sources - 1, 100, 100, 100, cycles);
    check(cycles <= Sources * 100 + 6, $sformatf(
          "all sources: %0d records took %0d cycles", Sources * 100, cycles));
    check(delivered - busy_delivered == Sources * 100, "all sources: records counted twice");

    $display("err_log: %0d checks, %0d errors", checks, errors);
    $display("err_log: %0d passed, %0d failed", (errors == 0) ? 1 : 0, (errors == 0) ? 0 : 1);
    $finish;
  end

endmodule
