package rvm_xbar_tb_pkg;

  // flits of one network in flight, checked per source and output
  class xbar_scoreboard #(
      type flit_t  = logic,
      int  NUM_IN  = 2,
      int  NUM_OUT = 2
  );
    typedef struct {
      flit_t           flit;
      int unsigned     seq;
      longint unsigned cycle;
    } record_t;

    string           name;
    int unsigned     latency;
    record_t         expected       [NUM_IN][NUM_OUT] [$];
    int unsigned     send_seq       [NUM_IN][NUM_OUT];
    longint unsigned last_out       [NUM_IN][NUM_OUT];
    bit              seen_out       [NUM_IN][NUM_OUT];
    longint unsigned sent_count;
    longint unsigned received_count;
    longint unsigned max_head_wait;
    longint unsigned max_raw_wait;
    int unsigned     errors;

    // Cycles in which an output had no credit, as running sums over a window of cycles. A cycle
    // is filed under the cycle in which a flit granted in it would leave.
    localparam int unsigned SlotW = 12;
    localparam longint unsigned HistoryCycles = 1 << SlotW;
    longint unsigned blocked_before[NUM_OUT][HistoryCycles];
    longint unsigned history_start;
    longint unsigned history_end;

    function logic [SlotW-1:0] slot(longint unsigned cycle);
      return cycle[SlotW-1:0];
    endfunction

    function new(string board_name, int unsigned board_latency);
      name    = board_name;
      latency = board_latency;
      clear();
      errors = 0;
    endfunction

    // state of a reset network, errors are kept
    function void clear();
      for (int i = 0; i < NUM_IN; i++) begin
        for (int o = 0; o < NUM_OUT; o++) begin
          expected[i][o].delete();
          send_seq[i][o] = 0;
          last_out[i][o] = 0;
          seen_out[i][o] = 0;
        end
      end
      sent_count     = 0;
      received_count = 0;
      max_head_wait  = 0;
      max_raw_wait   = 0;
      history_start  = 0;
      history_end    = 0;
      for (int o = 0; o < NUM_OUT; o++) blocked_before[o][0] = 0;
    endfunction

    // history restarts at a cycle, before which nothing waits
    function void restart_history(longint unsigned cycle);
      history_start = cycle;
      history_end   = cycle;
      for (int o = 0; o < NUM_OUT; o++) blocked_before[o][slot(cycle)] = 0;
    endfunction

    // credit state of every output in the next cycle of the history
    function void add_history(logic [NUM_OUT-1:0] blocked);
      for (int o = 0; o < NUM_OUT; o++) begin
        blocked_before[o][slot(history_end+1)] = blocked_before[o][slot(history_end)] +
            longint'(blocked[o]);
      end
      history_end++;
    endfunction

    // cycles without credit at an output in [first, last)
    function longint unsigned blocked_cycles(int out, longint unsigned first,
                                             longint unsigned last);
      if (first < history_start) first = history_start;
      if (last <= first) return 0;
      if (last > history_end || history_end - first >= HistoryCycles) begin
        error($sformatf(
              "output %0d: credit history does not cover cycles %0d to %0d", out, first, last));
        return 0;
      end
      return blocked_before[out][slot(last)] - blocked_before[out][slot(first)];
    endfunction

    function void error(string text);
      errors++;
      if (errors <= 20) $display("ERROR %s: %s", name, text);
    endfunction

    function int unsigned next_seq(int src, int out);
      return send_seq[src][out];
    endfunction

    function void sent(int src, int out, flit_t flit, longint unsigned cycle);
      record_t record;
      record.flit  = flit;
      record.seq   = send_seq[src][out];
      record.cycle = cycle;
      expected[src][out].push_back(record);
      send_seq[src][out]++;
      sent_count++;
    endfunction

    // src and seq are decoded from the payload by the caller
    function void received(int out, int src, int unsigned seq, flit_t flit, longint unsigned cycle);
      record_t         record;
      longint unsigned head_start;
      if (src < 0 || src >= NUM_IN) begin
        error($sformatf("output %0d: flit with unknown source %0d", out, src));
        return;
      end
      if (expected[src][out].size() == 0) begin
        error($sformatf(
              "output %0d: flit %0d from input %0d was never sent or is a duplicate", out, seq, src
              ));
        return;
      end
      record = expected[src][out].pop_front();
      received_count++;
      if (seq != record.seq) begin
        error($sformatf(
              "output %0d: input %0d sequence %0d arrived, %0d expected", out, src, seq, record.seq
              ));
      end else if (flit != record.flit) begin
        error($sformatf("output %0d: input %0d sequence %0d payload differs", out, src, seq));
      end

      // cycles spent at the head of its queue without a grant
      head_start = record.cycle + longint'(latency);
      if (seen_out[src][out] && last_out[src][out] + 1 > head_start) begin
        head_start = last_out[src][out] + 1;
      end
      if (cycle < head_start) begin
        error($sformatf(
              "output %0d: input %0d sequence %0d left after %0d cycles, below latency %0d",
              out,
              src,
              seq,
              cycle - record.cycle,
              latency
              ));
      end else begin
        longint unsigned wait_cycles;
        wait_cycles = cycle - head_start;
        if (wait_cycles > max_raw_wait) max_raw_wait = wait_cycles;
        wait_cycles -= blocked_cycles(out, head_start, cycle);
        if (wait_cycles > max_head_wait) max_head_wait = wait_cycles;
      end
      last_out[src][out] = cycle;
      seen_out[src][out] = 1;
    endfunction

    function int unsigned outstanding();
      int unsigned count = 0;
      for (int i = 0; i < NUM_IN; i++) begin
        for (int o = 0; o < NUM_OUT; o++) count += expected[i][o].size();
      end
      return count;
    endfunction

    function void check_drained();
      for (int i = 0; i < NUM_IN; i++) begin
        for (int o = 0; o < NUM_OUT; o++) begin
          if (expected[i][o].size() != 0) begin
            error($sformatf("input %0d output %0d: %0d flits lost", i, o, expected[i][o].size()));
          end
        end
      end
    endfunction
  endclass

  // credit side of one network source
  class xbar_source;
    string       name;
    int unsigned depth;
    int unsigned credits;
    int unsigned errors;

    function new(string source_name, int unsigned source_depth);
      name   = source_name;
      depth  = source_depth;
      errors = 0;
      clear();
    endfunction

    function void clear();
      credits = depth;
    endfunction

    function void credit_pulse();
      if (credits == depth) begin
        errors++;
        $display("ERROR %s: credit returned beyond the buffer depth %0d", name, depth);
      end else begin
        credits++;
      end
    endfunction

    function bit can_send();
      return credits != 0;
    endfunction

    function void send();
      if (credits == 0) begin
        errors++;
        $display("ERROR %s: flit sent without a credit", name);
      end else begin
        credits--;
      end
    endfunction

    function void check_returned();
      if (credits != depth) begin
        errors++;
        $display("ERROR %s: %0d of %0d credits not returned", name, depth - credits, depth);
      end
    endfunction
  endclass

  // slice input queue behind a request output
  class xbar_credit_sink;
    string       name;
    int unsigned depth;
    int unsigned occupancy;
    int unsigned errors;
    int unsigned drain_percent;

    function new(string sink_name, int unsigned sink_depth);
      name          = sink_name;
      depth         = sink_depth;
      errors        = 0;
      drain_percent = 100;
      clear();
    endfunction

    function void clear();
      occupancy = 0;
    endfunction

    function void receive();
      if (occupancy == depth) begin
        errors++;
        $display("ERROR %s: flit into a full slice queue of %0d", name, depth);
      end else begin
        occupancy++;
      end
    endfunction

    // one flit leaves per cycle at most, and its credit goes back
    function bit step();
      if (occupancy != 0 && ($urandom % 100) < drain_percent) begin
        occupancy--;
        return 1;
      end
      return 0;
    endfunction
  endclass

endpackage
