interface rvm_l2_atomic_tb_if (
    input logic clk
);
  import rvm_pkg::*;
  logic                     rst_n;
  logic                     op_valid;
  rvm_l2_amo_op_t           op;
  logic                     result_valid;
  rvm_l2_amo_result_t       result;
  logic               [3:0] busy_valid;
  rvm_l2_amo_key_t          busy_key     [4];
endinterface

module rvm_l2_atomic_tb #(
    parameter int unsigned FwdWindow = 4
);
  import rvm_pkg::*;

  localparam int unsigned Latency = 4;
  localparam int unsigned WatchdogCycles = 400000;

  typedef logic [12:0] key_bits_t;
  typedef logic [63:0] dword_t;
  typedef bit [63:0] fp_pair_t;

  logic clk = 1'b0;

  always #5 clk = !clk;

  rvm_l2_atomic_tb_if tb_if (.clk(clk));

  rvm_l2_atomic #(
      .CFG       (RVM_CFG_DEFAULT),
      .FWD_WINDOW(FwdWindow)
  ) dut (
      .clk         (clk),
      .rst_n       (tb_if.rst_n),
      .op_valid    (tb_if.op_valid),
      .op          (tb_if.op),
      .result_valid(tb_if.result_valid),
      .result      (tb_if.result),
      .busy_valid  (tb_if.busy_valid),
      .busy_key    (tb_if.busy_key)
  );

  // one lane of the reference model
  typedef struct {
    rvm_sector_data_t sector;
    dword_t           old_value;
    bit               known;
  } lane_outcome_t;

  class atomic_model;
    rvm_sector_data_t        data  [key_bits_t];
    bit                      poison[key_bits_t];
    bit               [31:0] fp_sum[ fp_pair_t];

    function automatic lane_outcome_t apply_lane(rvm_sector_data_t sector, rvm_amo_e amo, bit wide,
                                                 bit [2:0] word, dword_t operand, dword_t compare);
      lane_outcome_t outcome;
      outcome.sector = sector;
      outcome.known  = 1;
      if (wide) begin
        longint unsigned x = sector[64*word[2:1]+:64];
        longint unsigned y = operand;
        longint          sx = x;
        longint          sy = y;
        longint unsigned z;
        case (amo)
          RVM_AMO_ADD:  z = x + y;
          RVM_AMO_SMIN: z = (sx <= sy) ? x : y;
          RVM_AMO_SMAX: z = (sx >= sy) ? x : y;
          RVM_AMO_UMIN: z = (x <= y) ? x : y;
          RVM_AMO_UMAX: z = (x >= y) ? x : y;
          RVM_AMO_AND:  z = x & y;
          RVM_AMO_OR:   z = x | y;
          RVM_AMO_XOR:  z = x ^ y;
          RVM_AMO_EXCH: z = y;
          RVM_AMO_CAS:  z = (x == compare) ? y : x;
          default: begin
            z = x;
            outcome.known = 0;
          end
        endcase
        outcome.old_value = x;
        outcome.sector[64*word[2:1]+:64] = z;
      end else begin
        int unsigned x = sector[32*word+:32];
        int unsigned y = operand[31:0];
        int          sx = x;
        int          sy = y;
        int unsigned z;
        case (amo)
          RVM_AMO_ADD:  z = x + y;
          RVM_AMO_SMIN: z = (sx <= sy) ? x : y;
          RVM_AMO_SMAX: z = (sx >= sy) ? x : y;
          RVM_AMO_UMIN: z = (x <= y) ? x : y;
          RVM_AMO_UMAX: z = (x >= y) ? x : y;
          RVM_AMO_AND:  z = x & y;
          RVM_AMO_OR:   z = x | y;
          RVM_AMO_XOR:  z = x ^ y;
          RVM_AMO_EXCH: z = y;
          RVM_AMO_CAS:  z = (x == compare[31:0]) ? y : x;
          RVM_AMO_FADD: begin
            if (fp_sum.exists({x, y})) z = fp_sum[{x, y}];
            else begin
              z = x;
              outcome.known = 0;
            end
          end
          default: begin
            z = x;
            outcome.known = 0;
          end
        endcase
        outcome.old_value = {32'b0, x};
        outcome.sector[32*word+:32] = z;
      end
      return outcome;
    endfunction

    // lanes in order, lane 1 sees lane 0
    function automatic bit apply(input rvm_l2_amo_op_t request,
                                 output rvm_l2_amo_result_t expected);
      rvm_sector_data_t sector = data[request.key];
      bit               known = 1;
      expected            = '0;
      expected.key        = request.key;
      expected.lane_valid = request.lane_valid;
      expected.src        = request.src;
      expected.id         = request.id;
      expected.warp       = request.warp;
      for (int lane = 0; lane < 2; lane++) begin
        if (request.lane_valid[lane]) begin
          lane_outcome_t outcome;
          outcome = apply_lane(
              sector,
              request.amo,
              request.wide,
              request.word[lane],
              request.operand[lane],
              request.compare[lane]
          );
          sector = outcome.sector;
          expected.old_value[lane] = outcome.old_value;
          known = known && outcome.known;
        end
      end
      data[request.key]    = sector;
      expected.sector_data = sector;
      expected.poison      = poison[request.key];
      return known;
    endfunction
  endclass

  // array write log, so a read can be served as of an earlier cycle
  typedef struct {
    longint           cycle;
    rvm_sector_data_t data;
    bit               poison;
  } array_write_t;

  class slice_array;
    array_write_t log[key_bits_t][$];

    function automatic void write(key_bits_t key, longint cycle, rvm_sector_data_t data,
                                  bit poison);
      array_write_t entry;
      entry.cycle  = cycle;
      entry.data   = data;
      entry.poison = poison;
      log[key].push_back(entry);
      if (log[key].size() > 64) void'(log[key].pop_front());
    endfunction

    function automatic array_write_t read(key_bits_t key, longint cycle);
      array_write_t found = log[key][0];
      foreach (log[key][i]) if (log[key][i].cycle <= cycle) found = log[key][i];
      return found;
    endfunction

    // reads issued after a reset see everything written errors_at_start it
    function automatic void age_all();
      foreach (log[key]) begin
        array_write_t last = log[key][$];
        last.cycle = -1000000;
        log[key].delete();
        log[key].push_back(last);
      end
    endfunction
  endclass

  typedef struct {
    longint             due;
    rvm_l2_amo_result_t expected;
  } pending_t;

  class atomic_env;
    atomic_model                       model;
    slice_array                        array;
    pending_t                          pending                [         $];
    longint                            cycle                                = 0;
    virtual rvm_l2_atomic_tb_if        vif;
    longint                            last_op                [key_bits_t];
    longint                            last_plain             [key_bits_t];
    key_bits_t                         presented_key[longint];
    longint                            second_lane_cycle                    = -1;
    int                                checks                               = 0;
    int                                errors                               = 0;
    int                                tests_passed                         = 0;
    int                                tests_failed                         = 0;
    int                                ops_issued                           = 0;
    int                                fadd_ops                             = 0;
    bit                                garble_followers                     = 0;
    int                                garbled                              = 0;
    key_bits_t                         keys                   [         $];

    // vectors
    bit                         [31:0] pair_a                 [         $];
    bit                         [31:0] pair_b                 [         $];
    bit                         [31:0] pair_sum               [         $];
    bit                         [31:0] chain_start            [         $];
    int                                chain_first            [         $];
    int                                chain_length           [         $];
    bit                         [31:0] chain_operand          [         $];
    bit                         [31:0] chain_sum              [         $];

    function automatic void error(string message);
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
    endfunction

    // result and busy checks, once per cycle
    function automatic void monitor();
      if (vif.result_valid) begin
        if (pending.size() == 0) error("result with no op");
        else begin
          pending_t entry = pending.pop_front();
          checks++;
          if (entry.due != cycle) error($sformatf("result due at %0d", entry.due));
          if (vif.result !== entry.expected) begin
            error($sformatf(
                  "result mismatch key %h\n  got  old %h %h poison %b lanes %b\n  want old %h %h poison %b lanes %b\n  got  sector %h\n  want sector %h",
                  entry.expected.key,
                  vif.result.old_value[0],
                  vif.result.old_value[1],
                  vif.result.poison,
                  vif.result.lane_valid,
                  entry.expected.old_value[0],
                  entry.expected.old_value[1],
                  entry.expected.poison,
                  entry.expected.lane_valid,
                  vif.result.sector_data,
                  entry.expected.sector_data
                  ));
          end
          array.write(vif.result.key, cycle, vif.result.sector_data, vif.result.poison);
        end
      end else if (pending.size() > 0 && pending[0].due == cycle) begin
        error("result missing");
        void'(pending.pop_front());
      end
      for (int i = 0; i < 4; i++) begin
        longint when = cycle - 1 - longint'(i);
        bit want = presented_key.exists(when);
        if (vif.busy_valid[i] !== want || (want && vif.busy_key[i] !== presented_key[when]))
          error($sformatf("busy entry %0d wrong", i));
      end
      presented_key.delete(cycle - 8);
    endfunction

    task automatic count_cycles();
      forever begin
        @(posedge vif.clk);
        cycle++;
      end
    endtask

    task automatic run_monitor();
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n) monitor();
        if (cycle > longint'(WatchdogCycles)) begin
          $display("atomic: watchdog expired at cycle %0d", cycle);
          $fatal(1, "watchdog");
        end
      end
    endtask

    task automatic next_cycle();
      @(negedge vif.clk);
      vif.op_valid = 1'b0;
    endtask

    function automatic bit op_allowed(key_bits_t key, bit two_lanes);
      if (cycle == second_lane_cycle) return 0;
      if (last_plain.exists(key) && cycle - last_plain[key] <= longint'(FwdWindow)) return 0;
      return 1;
    endfunction

    function automatic bit plain_allowed(key_bits_t key);
      if (last_op.exists(key) && cycle - last_op[key] <= longint'(Latency)) return 0;
      return 1;
    endfunction

    // present one op in this cycle, waiting for the slice rules
    task automatic issue(rvm_l2_amo_op_t request);
      array_write_t stored;
      rvm_l2_amo_result_t expected;
      pending_t entry;
      while (!op_allowed(request.key, request.lane_valid == 2'b11)) next_cycle();
      stored = array.read(request.key, cycle - longint'(FwdWindow) - 1);
      request.sector_data = stored.data;
      request.poison = stored.poison;
      // the slice skips the array read of an op that has an older op on its sector in reach
      if (garble_followers && last_op.exists(request.key)
          && cycle - last_op[request.key] <= longint'(Latency) + longint'(FwdWindow)
          && !(last_plain.exists(request.key) && last_plain[request.key] > last_op[request.key]))
      begin
        request.sector_data = random_sector();
        garbled++;
      end
      if (!model.apply(request, expected)) error("model cannot predict this op");
      entry.due = cycle + longint'(Latency);
      entry.expected = expected;
      pending.push_back(entry);
      vif.op_valid = 1'b1;
      vif.op = request;
      last_op[request.key] = cycle;
      presented_key[cycle] = request.key;
      if (request.lane_valid == 2'b11) second_lane_cycle = cycle + 1;
      ops_issued++;
      if (request.amo == RVM_AMO_FADD) fadd_ops++;
      next_cycle();
    endtask

    // a full-sector write by the slice itself
    task automatic plain_write(key_bits_t key, rvm_sector_data_t data, bit poison);
      while (!plain_allowed(key)) next_cycle();
      array.write(key, cycle, data, poison);
      model.data[key]   = data;
      model.poison[key] = poison;
      last_plain[key]   = cycle;
      next_cycle();
    endtask

    task automatic idle(int count);
      repeat (count) next_cycle();
    endtask

    task automatic drain();
      while (pending.size() > 0) next_cycle();
      idle(FwdWindow + 2);
    endtask

    function automatic rvm_sector_data_t random_sector();
      rvm_sector_data_t value;
      for (int i = 0; i < 8; i++) value[32*i+:32] = $urandom;
      return value;
    endfunction

    function automatic dword_t edge_value();
      dword_t values[10] = '{
          64'h0,
          64'h1,
          64'hffff_ffff_ffff_ffff,
          64'h0000_0000_7fff_ffff,
          64'h0000_0000_8000_0000,
          64'h0000_0000_ffff_ffff,
          64'h7fff_ffff_ffff_ffff,
          64'h8000_0000_0000_0000,
          64'hffff_ffff_8000_0000,
          64'h0000_0001_0000_0000
      };
      if ($urandom_range(0, 2) == 0) return values[$urandom_range(0, 9)];
      return {$urandom, $urandom};
    endfunction

    function automatic rvm_l2_amo_key_t key_of(key_bits_t bits);
      return rvm_l2_amo_key_t'(bits);
    endfunction

    function automatic rvm_l2_amo_op_t new_op(key_bits_t key, rvm_amo_e amo, bit wide);
      rvm_l2_amo_op_t request = '0;
      request.key  = key_of(key);
      request.amo  = amo;
      request.wide = wide;
      request.src  = 4'($urandom);
      request.id   = 6'($urandom);
      request.warp = 6'($urandom);
      return request;
    endfunction

    // a compare value that hits the current word when asked to
    function automatic dword_t compare_for(key_bits_t key, bit wide, bit [2:0] word, bit hit);
      rvm_sector_data_t sector = model.data[key];
      if (!hit) return edge_value();
      return wide ? sector[64*word[2:1]+:64] : {$urandom, sector[32*word+:32]};
    endfunction

    function automatic rvm_amo_e random_integer_amo();
      return rvm_amo_e'($urandom_range(0, 9));
    endfunction

    function automatic rvm_l2_amo_op_t random_op(key_bits_t key);
      rvm_l2_amo_op_t request = new_op(key, random_integer_amo(), $urandom_range(0, 2) == 0);
      int pick = $urandom_range(0, 99);
      request.lane_valid = pick < 50 ? 2'b01 : pick < 85 ? 2'b11 : pick < 98 ? 2'b10 : 2'b00;
      for (int lane = 0; lane < 2; lane++) begin
        request.word[lane] = 3'($urandom);
        if (request.wide) request.word[lane][0] = 1'b0;
        request.operand[lane] = edge_value();
      end
      if ($urandom_range(0, 2) == 0) request.word[1] = request.word[0];
      request.compare[0] =
          compare_for(key, request.wide, request.word[0], 1'($urandom_range(0, 1)));
      request.compare[1] = edge_value();
      if ($urandom_range(0, 1) == 0) begin
        // compare against the word as lane 0 will leave it
        lane_outcome_t after;
        after = model.apply_lane(
            model.data[key],
            request.amo,
            request.wide,
            request.word[0],
            request.operand[0],
            request.compare[0]
        );
        request.compare[1] = request.wide ? after.sector[64*request.word[1][2:1]+:64]
                                          : {32'b0, after.sector[32*request.word[1]+:32]};
      end
      return request;
    endfunction

    task automatic finish_test(string name, int errors_before);
      drain();
      if (errors == errors_before) begin
        tests_passed++;
        $display("PASS %s", name);
      end else begin
        tests_failed++;
        $display("FAIL %s", name);
      end
    endtask

    // tests
    task automatic test_same_word_stream();
      int errors_at_start = errors;
      key_bits_t key = keys[0];
      rvm_amo_e amos[5] = '{RVM_AMO_ADD, RVM_AMO_XOR, RVM_AMO_UMAX, RVM_AMO_SMIN, RVM_AMO_OR};
      foreach (amos[a]) begin
        for (int i = 0; i < 64; i++) begin
          rvm_l2_amo_op_t request = new_op(key, amos[a], a == 1);
          request.lane_valid = 2'b01;
          request.word[0] = 3'd2;
          request.operand[0] = edge_value();
          issue(request);
        end
      end
      for (int i = 0; i < 64; i++) begin
        rvm_l2_amo_op_t request = new_op(key, RVM_AMO_ADD, 0);
        request.lane_valid = 2'b11;
        request.word = '{3'd5, 3'd5};
        request.operand = '{64'd1, 64'd3};
        issue(request);
      end
      finish_test("same_word_stream", errors_at_start);
    endtask

    task automatic test_both_lanes_one_word();
      int errors_at_start = errors;
      for (int amo = 0; amo <= 9; amo++) begin
        for (int wide = 0; wide < 2; wide++) begin
          for (int i = 0; i < 8; i++) begin
            key_bits_t key = keys[i%4];
            rvm_l2_amo_op_t request = new_op(key, rvm_amo_e'(amo), wide[0]);
            request.lane_valid = 2'b11;
            request.word[0] = 3'($urandom) & (wide[0] ? 3'b110 : 3'b111);
            request.word[1] = request.word[0];
            request.operand = '{edge_value(), edge_value()};
            request.compare[0] = compare_for(key, wide[0], request.word[0], i[0]);
            request.compare[1] = edge_value();
            issue(request);
          end
        end
      end
      finish_test("both_lanes_one_word", errors_at_start);
    endtask

    task automatic test_cas();
      int errors_at_start = errors;
      for (int i = 0; i < 200; i++) begin
        key_bits_t key = keys[i%3];
        bit wide = i[1];
        rvm_l2_amo_op_t request = new_op(key, RVM_AMO_CAS, wide);
        lane_outcome_t after;
        request.lane_valid = 2'b11;
        request.word[0] = wide ? 3'd4 : 3'd7;
        request.word[1] = request.word[0];
        request.operand = '{edge_value(), edge_value()};
        request.compare[0] = compare_for(key, wide, request.word[0], i[2]);
        after = model.apply_lane(
            model.data[key],
            RVM_AMO_CAS,
            wide,
            request.word[0],
            request.operand[0],
            request.compare[0]
        );
        // lane 1 hits on the value lane 0 leaves, or misses
        request.compare[1] = wide ? after.sector[64*2+:64] : {32'b0, after.sector[32*7+:32]};
        if (i[3]) request.compare[1] = request.compare[1] ^ 64'h1;
        issue(request);
      end
      finish_test("cas_hit_miss", errors_at_start);
    endtask

    task automatic test_signed_edges();
      int errors_at_start = errors;
      dword_t values[8] = '{
          64'h0,
          64'h7fff_ffff,
          64'h8000_0000,
          64'hffff_ffff,
          64'h7fff_ffff_ffff_ffff,
          64'h8000_0000_0000_0000,
          64'hffff_ffff_ffff_ffff,
          64'h1
      };
      for (int amo = 1; amo <= 4; amo++) begin
        for (int wide = 0; wide < 2; wide++) begin
          foreach (values[x]) begin
            foreach (values[y]) begin
              rvm_sector_data_t sector = random_sector();
              key_bits_t key = keys[4+(x%4)];
              rvm_l2_amo_op_t request = new_op(key, rvm_amo_e'(amo), wide[0]);
              if (wide[0]) sector[64*1+:64] = values[x];
              else sector[32*3+:32] = values[x][31:0];
              plain_write(key, sector, 0);
              request.lane_valid = 2'b01;
              request.word[0] = wide[0] ? 3'd2 : 3'd3;
              request.operand[0] = values[y];
              issue(request);
            end
          end
        end
      end
      finish_test("signed_unsigned_edges", errors_at_start);
    endtask

    // gaps around the window edge between two ops on one sector
    task automatic test_window();
      int errors_at_start = errors;
      for (int gap = 0; gap < 12; gap++) begin
        for (int i = 0; i < 20; i++) begin
          key_bits_t key = keys[8+(i%2)];
          issue(random_op(key));
          idle(gap);
          issue(random_op(key));
          if (i % 5 == 0) plain_write(key, random_sector(), $urandom_range(0, 3) == 0);
        end
      end
      finish_test("forward_window_gaps", errors_at_start);
    endtask

    // every op with an older op on its sector presented up to the forwarding reach before it gets
    // a random sector in place of the array data, which the unit must never use
    task automatic test_unread_followers();
      int errors_at_start = errors;
      garble_followers = 1;
      for (int i = 0; i < 3000; i++) begin
        key_bits_t key = keys[8+$urandom_range(0, 1)];
        rvm_l2_amo_op_t request = random_op(key);
        if (i % 3 != 0) request.lane_valid = 2'b01;
        issue(request);
        if ($urandom_range(0, 1) == 0) idle($urandom_range(0, Latency + FwdWindow + 1));
      end
      garble_followers = 0;
      if (garbled == 0) error("no op was presented without its array data");
      finish_test("unread_followers", errors_at_start);
    endtask

    task automatic test_poison();
      int errors_at_start = errors;
      plain_write(keys[10], random_sector(), 1);
      plain_write(keys[11], random_sector(), 0);
      for (int i = 0; i < 100; i++) issue(random_op(keys[10+(i%2)]));
      plain_write(keys[10], random_sector(), 0);
      for (int i = 0; i < 20; i++) issue(random_op(keys[10]));
      finish_test("poison_passes_through", errors_at_start);
    endtask

    task automatic test_random(int count, int key_count);
      int errors_at_start = errors;
      for (int i = 0; i < count; i++) begin
        key_bits_t key = keys[($urandom_range(0, 3)==0)?0 : $urandom_range(0, key_count-1)];
        int pick = $urandom_range(0, 99);
        if (pick < 3) plain_write(key, random_sector(), $urandom_range(0, 7) == 0);
        else if (pick < 8) idle($urandom_range(1, 6));
        else issue(random_op(key));
      end
      finish_test($sformatf("random_%0d_keys", key_count), errors_at_start);
    endtask

    // single adds from the vector file, two per op on different words
    task automatic test_fp32_pairs();
      int errors_at_start = errors;
      int index = 0;
      int slot = 0;
      while (index < pair_a.size()) begin
        key_bits_t key = keys[12+(slot%8)];
        rvm_sector_data_t sector = random_sector();
        int first = index;
        int count = (pair_a.size() - index >= 8) ? 8 : pair_a.size() - index;
        for (int w = 0; w < count; w++) sector[32*w+:32] = pair_a[index+w];
        plain_write(key, sector, 0);
        for (int w = 0; w < count; w += 2) begin
          rvm_l2_amo_op_t request = new_op(key, RVM_AMO_FADD, 0);
          request.lane_valid = (w + 1 < count) ? 2'b11 : 2'b01;
          request.word[0] = 3'(w);
          request.word[1] = 3'(w + 1);
          request.operand[0] = {32'b0, pair_b[first+w]};
          if (w + 1 < count) request.operand[1] = {32'b0, pair_b[first+w+1]};
          issue(request);
        end
        index += count;
        slot++;
      end
      finish_test("fp32_vector_pairs", errors_at_start);
    endtask

    // chains back to back on one word, mixed with integer ops on the other words
    task automatic test_fp32_chains(bit two_lanes, bit mixed);
      int errors_at_start = errors;
      string name = two_lanes ? "fp32_chains_two_lanes" : "fp32_chains_one_lane";
      foreach (chain_start[c]) begin
        key_bits_t key = keys[c%4];
        bit [2:0] word = 3'(c);
        rvm_sector_data_t sector = model.data[key];
        int step = 0;
        sector[32*word+:32] = chain_start[c];
        plain_write(key, sector, 0);
        while (step < chain_length[c]) begin
          rvm_l2_amo_op_t request = new_op(key, RVM_AMO_FADD, 0);
          if (mixed && $urandom_range(0, 2) == 0) begin
            request = random_op(key);
            request.wide = 0;
            request.lane_valid = 2'b01;
            request.word[0] = word ^ 3'($urandom_range(1, 7));
            issue(request);
            continue;
          end
          request.lane_valid = 2'b01;
          request.word = '{word, word};
          request.operand[0] = {32'b0, chain_operand[chain_first[c]+step]};
          step++;
          if (two_lanes && step < chain_length[c]) begin
            request.lane_valid = 2'b11;
            request.operand[1] = {32'b0, chain_operand[chain_first[c]+step]};
            step++;
          end
          issue(request);
        end
      end
      if (mixed) name = {name, "_mixed"};
      finish_test(name, errors_at_start);
    endtask

    // reset with ops in flight, then an op in the first cycle after reset
    task automatic test_reset();
      int errors_at_start = errors;
      for (int i = 0; i < 6; i++) issue(random_op(keys[0]));
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      vif.op_valid = 1'b0;
      repeat (3) begin
        @(negedge vif.clk);
        if (vif.result_valid || vif.busy_valid != '0) error("outputs active in reset");
      end
      pending.delete();
      presented_key.delete();
      second_lane_cycle = -1;
      // in-flight ops are lost, the array holds the truth
      foreach (array.log[key]) begin
        model.data[key]   = array.log[key][$].data;
        model.poison[key] = array.log[key][$].poison;
      end
      array.age_all();
      last_op.delete();
      last_plain.delete();
      vif.rst_n = 1'b1;
      for (int i = 0; i < 30; i++) issue(random_op(keys[0]));
      finish_test("reset_in_traffic", errors_at_start);
    endtask

    task automatic load_vectors(string path);
      int file = $fopen(path, "r");
      string line;
      if (file == 0) $fatal(1, "cannot open %s", path);
      while ($fgets(
          line, file
      ) > 0) begin
        bit [31:0] a, b, c;
        if (line.len() < 2 || line[0] == "#") continue;
        if (line[0] == "P") begin
          if ($sscanf(line, "P %h %h %h", a, b, c) != 3) $fatal(1, "bad vector line: %s", line);
          pair_a.push_back(a);
          pair_b.push_back(b);
          pair_sum.push_back(c);
          model.fp_sum[{a, b}] = c;
        end else if (line[0] == "S") begin
          if ($sscanf(line, "S %h", a) != 1) $fatal(1, "bad vector line: %s", line);
          chain_start.push_back(a);
          chain_first.push_back(chain_operand.size());
          chain_length.push_back(0);
        end else if (line[0] == "C") begin
          bit [31:0] previous;
          if ($sscanf(line, "C %h %h", b, c) != 2) $fatal(1, "bad vector line: %s", line);
          previous = (chain_length[$] == 0) ? chain_start[$] : chain_sum[$];
          chain_operand.push_back(b);
          chain_sum.push_back(c);
          chain_length[$] = chain_length[$] + 1;
          model.fp_sum[{previous, b}] = c;
        end else $fatal(1, "bad vector line: %s", line);
      end
      $fclose(file);
      if (pair_a.size() == 0 || chain_start.size() == 0) $fatal(1, "no vectors in %s", path);
    endtask

    task automatic run(string vectors);
      load_vectors(vectors);

      // array contents before the first op
      for (int i = 0; i < 20; i++) begin
        automatic key_bits_t key = key_bits_t'({7'(5 * i + 1), 4'(i), 2'(i)});
        keys.push_back(key);
        array.write(key, -1000000, random_sector(), 0);
        model.data[key]   = array.log[key][0].data;
        model.poison[key] = 0;
      end

      fork
        count_cycles();
        run_monitor();
      join_none
      repeat (3) @(negedge vif.clk);
      vif.rst_n = 1'b1;
      next_cycle();

      test_same_word_stream();
      test_both_lanes_one_word();
      test_cas();
      test_signed_edges();
      test_window();
      test_unread_followers();
      test_poison();
      test_random(20000, 3);
      test_random(20000, 12);
      test_fp32_pairs();
      test_fp32_chains(0, 0);
      test_fp32_chains(1, 0);
      test_fp32_chains(1, 1);
      garble_followers = 1;
      test_fp32_chains(0, 1);
      garble_followers = 0;
      test_reset();
      test_random(2000, 6);

      $display("atomic: %0d ops (%0d fadd), %0d results checked, %0d fp32 pairs, %0d chains",
               ops_issued, fadd_ops, checks, pair_a.size(), chain_start.size());
      $display("atomic: %0d passed, %0d failed", tests_passed, tests_failed);
      if (tests_failed != 0 || errors != 0 || checks == 0) $fatal(1, "atomic unit test failed");
    endtask

    function new(virtual rvm_l2_atomic_tb_if vif);
      this.vif = vif;
      model = new();
      array = new();
    endfunction
  endclass

  initial begin
    string vectors;
    int    seed;
    atomic_env env;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "dv/tests/cases/fp32_add_vectors.txt";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    tb_if.rst_n = 1'b0;
    tb_if.op_valid = 1'b0;
    tb_if.op = '0;
    env = new(tb_if);
    env.run(vectors);
    $finish;
  end

endmodule
