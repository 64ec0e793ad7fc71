module rvm_xbar_bench
  import rvm_pkg::*;
  import rvm_xbar_tb_pkg::*;
#(
    parameter rvm_cfg_t    CFG  = RVM_CFG_DEFAULT,
    parameter string       NAME = "default",
    parameter int unsigned SEED = 1
) (
    input  logic        clk,
    output logic        done,
    output int unsigned passed,
    output int unsigned failed
);

  localparam int unsigned NumSms = CFG.num_sms;
  localparam int unsigned NumSlices = CFG.num_slices;
  localparam int unsigned NumRspOut = 2 * NumSms;
  localparam int unsigned ReqW = $bits(rvm_req_flit_t);
  localparam int unsigned RspW = $bits(rvm_rsp_flit_t);

  // minimum cycles from the cycle a flit is presented to the cycle it is at the output
  localparam int unsigned Latency = 4;

  // stated bound on cycles at the head of a queue without a grant
  localparam int unsigned AgeMax = (1 << $clog2(CFG.xbar_starve_limit)) - 1;
  localparam int unsigned ReqBound = AgeMax + CFG.xbar_buf_depth * NumSms;
  localparam int unsigned RspBound = AgeMax + CFG.xbar_buf_depth * NumSlices;

  localparam real ThroughputTarget = 0.9;
  localparam int unsigned WarmCycles = 1000;
  localparam int unsigned MeasureCycles = 8000;
  localparam int unsigned WatchdogCycles = 2000;

  typedef xbar_scoreboard#(rvm_req_flit_t, NumSms, NumSlices) req_board_t;
  typedef xbar_scoreboard#(rvm_rsp_flit_t, NumSlices, NumRspOut) rsp_board_t;

  // dut
  logic                          rst_n;
  logic          [   NumSms-1:0] req_in_valid;
  rvm_req_flit_t                 req_in         [   NumSms];
  logic          [   NumSms-1:0] req_in_credit;
  logic          [NumSlices-1:0] req_out_valid;
  rvm_req_flit_t                 req_out        [NumSlices];
  logic          [NumSlices-1:0] req_out_credit;
  logic          [NumSlices-1:0] rsp_in_valid;
  rvm_rsp_flit_t                 rsp_in         [NumSlices];
  logic          [NumSlices-1:0] rsp_in_credit;
  logic          [NumRspOut-1:0] rsp_out_valid;
  rvm_rsp_flit_t                 rsp_out        [NumRspOut];
  logic                          req_stall;

  rvm_xbar #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_in_valid  (req_in_valid),
      .req_in        (req_in),
      .req_in_credit (req_in_credit),
      .req_out_valid (req_out_valid),
      .req_out       (req_out),
      .req_out_credit(req_out_credit),
      .rsp_in_valid  (rsp_in_valid),
      .rsp_in        (rsp_in),
      .rsp_in_credit (rsp_in_credit),
      .rsp_out_valid (rsp_out_valid),
      .rsp_out       (rsp_out),
      .stall         (req_stall)
  );

  // models
  req_board_t      req_board;
  rsp_board_t      rsp_board;
  xbar_source      req_source     [   NumSms];
  xbar_source      rsp_source     [NumSlices];
  xbar_credit_sink req_sink       [NumSlices];

  // traffic of the running phase
  int unsigned     req_rate;
  int unsigned     rsp_rate;
  int unsigned     hot_percent;
  int              forced_out;
  bit              spread_out;
  bit              rotate_out;
  bit              traffic_on;
  longint unsigned cycle;
  longint unsigned req_delivered;
  longint unsigned rsp_delivered;
  int unsigned     other_errors;

  // credit count of each slice output, a cycle at a time as the grants become known
  int unsigned     credit_model   [NumSlices];
  logic            credit_returned[NumSlices] [Latency-1];

  function automatic int unsigned total_errors();
    int unsigned count = req_board.errors + rsp_board.errors + other_errors;
    foreach (req_source[i]) count += req_source[i].errors;
    foreach (rsp_source[i]) count += rsp_source[i].errors;
    foreach (req_sink[i]) count += req_sink[i].errors;
    return count;
  endfunction

  function automatic void error(string text);
    other_errors++;
    $display("ERROR %s: %s", NAME, text);
  endfunction

  // spread traffic sends every input to an output of its own, rotating traffic to every output
  // in turn
  function automatic int pick_out(int src, int num_in, int num_out);
    if (forced_out >= 0) return forced_out;
    if (spread_out) return src * num_out / num_in;
    if (rotate_out) return int'((longint'(src) + cycle) % longint'(num_out));
    if (hot_percent != 0 && ($urandom % 100) < hot_percent) return 0;
    return int'($urandom % num_out);
  endfunction

  function automatic rvm_req_flit_t make_req(int src, int out, int unsigned seq);
    logic [((ReqW+31)/32)*32-1:0] bits;
    rvm_req_flit_t flit;
    for (int b = 0; b < (ReqW + 31) / 32; b++) bits[32*b+:32] = $urandom;
    flit             = rvm_req_flit_t'(bits[ReqW-1:0]);
    flit.src         = RVM_SM_W'(src);
    flit.dst         = RVM_SLICE_W'(out);
    flit.data[31:0]  = seq;
    flit.data[39:32] = 8'(src);
    flit.data[47:40] = 8'(out);
    return flit;
  endfunction

  function automatic rvm_rsp_flit_t make_rsp(int src, int out, int unsigned seq);
    logic [((RspW+31)/32)*32-1:0] bits;
    rvm_rsp_flit_t flit;
    for (int b = 0; b < (RspW + 31) / 32; b++) bits[32*b+:32] = $urandom;
    flit             = rvm_rsp_flit_t'(bits[RspW-1:0]);
    flit.dst         = RVM_SM_W'(out / 2);
    flit.port        = 1'(out % 2);
    flit.data[31:0]  = seq;
    flit.data[39:32] = 8'(src);
    flit.data[47:40] = 8'(out);
    return flit;
  endfunction

  // one cycle, outputs sampled and inputs driven at the falling edge
  task automatic tick();
    @(negedge clk);
    cycle++;

    if (rst_n) begin
      logic [NumSlices-1:0] blocked;
      for (int o = 0; o < NumSlices; o++) begin
        if (req_out_valid[o]) begin
          if (int'(req_out[o].dst) != o || int'(req_out[o].data[47:40]) != o) begin
            error($sformatf("request output %0d: flit for slice %0d", o, req_out[o].dst));
          end
          req_board.received(o, int'(req_out[o].data[39:32]), req_out[o].data[31:0], req_out[o],
                             cycle);
          req_sink[o].receive();
          req_delivered++;
        end
      end
      for (int o = 0; o < NumRspOut; o++) begin
        if (rsp_out_valid[o]) begin
          if (int'({rsp_out[o].dst, rsp_out[o].port}) != o || int'(rsp_out[o].data[47:40]) != o)
          begin
            error(
                $sformatf(
                "response output %0d: flit for sm %0d port %0d", o, rsp_out[o].dst, rsp_out[o].port
                ));
          end
          rsp_board.received(o, int'(rsp_out[o].data[39:32]), rsp_out[o].data[31:0], rsp_out[o],
                             cycle);
          rsp_delivered++;
        end
      end
      // A flit leaving now was granted latency - 1 cycles ago. Its credit counts as spent from
      // the grant cycle on, so the next allocation already sees one credit fewer.
      for (int o = 0; o < NumSlices; o++) begin
        blocked[o] = credit_model[o] == 0;
        if (req_out_valid[o] && blocked[o]) begin
          error($sformatf("request output %0d: flit granted without a credit", o));
        end
        credit_model[o] = credit_model[o] - int'(req_out_valid[o] && !blocked[o])
            + int'(credit_returned[o][Latency-2]);
      end
      req_board.add_history(blocked);
      rsp_board.add_history('0);
      if (req_stall && req_board.outstanding() == 0) begin
        error("stall asserted with no request flit in the network");
      end
      for (int i = 0; i < NumSms; i++) if (req_in_credit[i]) req_source[i].credit_pulse();
      for (int i = 0; i < NumSlices; i++) if (rsp_in_credit[i]) rsp_source[i].credit_pulse();
    end else begin
      if (req_out_valid != '0 || rsp_out_valid != '0 || req_in_credit != '0 || rsp_in_credit != '0)
      begin
        error("valid or credit output asserted in reset");
      end
      foreach (credit_model[o]) credit_model[o] = CFG.l2_in_depth;
      foreach (credit_returned[o, k]) credit_returned[o][k] = 1'b0;
      req_board.restart_history(cycle + 1);
      rsp_board.restart_history(cycle + 1);
    end

    // slice credits
    for (int o = 0; o < NumSlices; o++) begin
      req_out_credit[o] = rst_n && req_sink[o].step();
      for (int k = Latency - 2; k > 0; k--) credit_returned[o][k] = credit_returned[o][k-1];
      credit_returned[o][0] = req_out_credit[o];
    end

    // injection
    for (int i = 0; i < NumSms; i++) begin
      req_in_valid[i] = 1'b0;
      if (rst_n && traffic_on && req_source[i].can_send() && ($urandom % 100) < req_rate) begin
        int out = pick_out(i, NumSms, NumSlices);
        req_in[i]       = make_req(i, out, req_board.next_seq(i, out));
        req_in_valid[i] = 1'b1;
        req_source[i].send();
        req_board.sent(i, out, req_in[i], cycle);
      end
    end
    for (int i = 0; i < NumSlices; i++) begin
      rsp_in_valid[i] = 1'b0;
      if (rst_n && traffic_on && rsp_source[i].can_send() && ($urandom % 100) < rsp_rate) begin
        int out = pick_out(i, NumSlices, NumRspOut);
        rsp_in[i]       = make_rsp(i, out, rsp_board.next_seq(i, out));
        rsp_in_valid[i] = 1'b1;
        rsp_source[i].send();
        rsp_board.sent(i, out, rsp_in[i], cycle);
      end
    end
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) tick();
  endtask

  function automatic void set_sinks(int unsigned percent);
    foreach (req_sink[o]) req_sink[o].drain_percent = percent;
  endfunction

  // stop traffic, let every flit and credit come back
  task automatic drain();
    longint unsigned last_progress = cycle;
    longint unsigned last_count = req_board.received_count + rsp_board.received_count;
    traffic_on = 0;
    forced_out = -1;
    set_sinks(100);
    while (req_board.outstanding() != 0 || rsp_board.outstanding() != 0) begin
      tick();
      if (req_board.received_count + rsp_board.received_count != last_count) begin
        last_count    = req_board.received_count + rsp_board.received_count;
        last_progress = cycle;
      end else if (cycle - last_progress > longint'(WatchdogCycles)) begin
        error($sformatf(
              "watchdog: no flit delivered for %0d cycles, %0d and %0d outstanding",
              WatchdogCycles,
              req_board.outstanding(),
              rsp_board.outstanding()
              ));
        break;
      end
    end
    run(8);
    req_board.check_drained();
    rsp_board.check_drained();
    foreach (req_source[i]) req_source[i].check_returned();
    foreach (rsp_source[i]) rsp_source[i].check_returned();
    foreach (req_sink[o]) begin
      if (req_sink[o].occupancy != 0) error($sformatf("slice queue %0d not drained", o));
    end
  endtask

  function automatic void clear_models();
    req_board.clear();
    rsp_board.clear();
    foreach (req_source[i]) req_source[i].clear();
    foreach (rsp_source[i]) rsp_source[i].clear();
    foreach (req_sink[o]) req_sink[o].clear();
  endfunction

  task automatic reset_dut(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    req_in_valid = '0;
    rsp_in_valid = '0;
    req_out_credit = '0;
    clear_models();
    run(cycles);
    rst_n = 1'b1;
  endtask

  // phase bookkeeping
  int unsigned phase_errors;

  function automatic void phase_start(string phase);
    phase_errors = total_errors();
    req_board.max_head_wait = 0;
    req_board.max_raw_wait = 0;
    rsp_board.max_head_wait = 0;
    $display("%s: %s", NAME, phase);
  endfunction

  // a request flit is charged only the cycles in which its slice output held a credit
  function automatic void check_bounds();
    $display("%s: longest head-of-queue wait %0d cycles request, %0d response (bounds %0d and %0d)",
             NAME, req_board.max_head_wait, rsp_board.max_head_wait, ReqBound, RspBound);
    $display("%s: longest request wait including cycles without credit %0d", NAME,
             req_board.max_raw_wait);
    if (req_board.max_head_wait > longint'(ReqBound)) begin
      error($sformatf(
            "request flit waited %0d cycles at a queue head, bound %0d",
            req_board.max_head_wait,
            ReqBound
            ));
    end
    if (rsp_board.max_head_wait > longint'(RspBound)) begin
      error($sformatf(
            "response flit waited %0d cycles at a queue head, bound %0d",
            rsp_board.max_head_wait,
            RspBound
            ));
    end
  endfunction

  function automatic void phase_end(string phase);
    if (total_errors() == phase_errors) begin
      passed++;
      $display("PASS %s %s", NAME, phase);
    end else begin
      failed++;
      $display("FAIL %s %s", NAME, phase);
    end
  endfunction

  // random traffic with slow slices
  task automatic phase_random();
    phase_start("random");
    traffic_on = 1;
    for (int round = 0; round < 12; round++) begin
      req_rate    = 20 + $urandom % 81;
      rsp_rate    = 20 + $urandom % 81;
      hot_percent = ($urandom % 4 == 0) ? 30 : 0;
      foreach (req_sink[o]) req_sink[o].drain_percent = 10 + $urandom % 91;
      run(500);
    end
    hot_percent = 0;
    drain();
    check_bounds();
    phase_end("random");
  endtask

  // a stopped slice gets exactly its queue depth
  task automatic phase_credit();
    phase_start("credits");
    for (int pass = 0; pass < 2; pass++) begin
      int out = (pass == 0) ? 0 : int'(NumSlices) - 1;
      set_sinks(100);
      req_sink[out].drain_percent = 0;
      forced_out = out;
      req_rate = 100;
      rsp_rate = 0;
      traffic_on = 1;
      run(4 * CFG.xbar_buf_depth);
      traffic_on = 0;
      run(32);
      if (req_board.outstanding() > req_sink[out].occupancy && !req_stall) begin
        error($sformatf(
              "stall low while %0d flits wait for stopped slice %0d",
              req_board.outstanding() - req_sink[out].occupancy,
              out
              ));
      end
      if (req_sink[out].occupancy != CFG.l2_in_depth) begin
        error($sformatf(
              "stopped slice %0d holds %0d flits, its queue depth is %0d",
              out,
              req_sink[out].occupancy,
              CFG.l2_in_depth
              ));
      end
      drain();
    end
    forced_out = -1;
    check_bounds();
    phase_end("credits");
  endtask

  // response network throughput under uniform saturating traffic
  task automatic phase_saturation();
    longint unsigned req_start;
    longint unsigned rsp_start;
    real req_throughput;
    real rsp_throughput;
    phase_start("saturation");
    set_sinks(100);
    req_rate = 100;
    rsp_rate = 100;
    hot_percent = 0;
    traffic_on = 1;
    run(WarmCycles);
    req_start = req_delivered;
    rsp_start = rsp_delivered;
    run(MeasureCycles);
    req_throughput = real'(req_delivered - req_start) / (real'(NumSms) * real'(MeasureCycles));
    rsp_throughput = real'(rsp_delivered - rsp_start) / (real'(NumSlices) * real'(MeasureCycles));
    $display(
        "%s: response network %0dx%0d saturation throughput %.3f flit/input/cycle (target %.2f)",
        NAME, NumSlices, NumRspOut, rsp_throughput, ThroughputTarget);
    $display("%s: request network %0dx%0d saturation throughput %.3f flit/input/cycle", NAME,
             NumSms, NumSlices, req_throughput);
    if (rsp_throughput < ThroughputTarget) begin
      error($sformatf("response throughput %.3f below %.2f", rsp_throughput, ThroughputTarget));
    end
    drain();
    check_bounds();
    phase_end("saturation");
  endtask

  // most traffic to one output starves the rest of each input
  task automatic phase_hotspot();
    phase_start("hotspot");
    set_sinks(100);
    req_rate = 100;
    rsp_rate = 100;
    traffic_on = 1;
    hot_percent = 75;
    run(3000);
    hot_percent = 95;
    run(3000);
    hot_percent = 0;
    drain();
    check_bounds();
    phase_end("hotspot");
  endtask

  // reset in mid-traffic, then traffic from the first cycle after it
  task automatic phase_reset();
    phase_start("reset");
    traffic_on = 1;
    req_rate   = 70;
    rsp_rate   = 70;
    set_sinks(50);
    run(300 + $urandom % 300);
    reset_dut(3 + $urandom % 4);
    req_rate = 100;
    rsp_rate = 100;
    tick();
    if (req_in_valid != '1 || rsp_in_valid != '1) begin
      error("not every source sent in the first cycle after reset");
    end
    req_rate = 70;
    rsp_rate = 70;
    run(1000);
    drain();
    check_bounds();
    phase_end("reset");
  endtask

  // Every slice queue stopped, so that each one fills to exactly its depth. A credit count
  // that a reset left low or high shows here.
  task automatic check_slice_credits(string when);
    set_sinks(0);
    forced_out = -1;
    spread_out = 0;
    rotate_out = 1;
    req_rate   = 100;
    rsp_rate   = 0;
    traffic_on = 1;
    run(8 * CFG.l2_in_depth + NumSlices * CFG.xbar_buf_depth / NumSms);
    traffic_on = 0;
    rotate_out = 0;
    run(32);
    foreach (req_sink[o]) begin
      if (req_sink[o].occupancy != CFG.l2_in_depth) begin
        error($sformatf(
              "%s: stopped slice %0d holds %0d flits, its queue depth is %0d",
              when,
              o,
              req_sink[o].occupancy,
              CFG.l2_in_depth
              ));
      end
    end
    drain();
  endtask

  // Reset while every request output and every response input holds a grant. The grant
  // registers are read only to time the reset.
  task automatic phase_reset_granted();
    int unsigned waited;
    phase_start("reset with every output granted");
    check_slice_credits("after the first reset");
    set_sinks(100);
    spread_out = 1;
    req_rate   = 100;
    rsp_rate   = 100;
    traffic_on = 1;
    run(64);
    waited = 0;
    while (!all_granted() && waited < 1000) begin
      tick();
      waited++;
    end
    if (!all_granted()) error("no cycle with every request output and response input granted");

    // reset in the same cycle, right after the check
    rst_n = 1'b0;
    req_in_valid = '0;
    rsp_in_valid = '0;
    req_out_credit = '0;
    clear_models();
    run(1 + $urandom % 3);
    rst_n = 1'b1;
    spread_out = 0;
    traffic_on = 0;
    // a flit at an output now was never sent, which the scoreboards report
    run(8);
    check_slice_credits("after a reset under grants");
    check_bounds();
    phase_end("reset with every output granted");
  endtask

  function automatic bit all_granted();
    logic [NumSlices-1:0] req_granted;
    foreach (req_granted[o]) req_granted[o] = |u_dut.u_req_net.u_alloc.grant_in_q[o];
    return &req_granted && &u_dut.u_rsp_net.u_alloc.grant_valid_q;
  endfunction

  // a lone flit granted at once is never counted as a stall
  task automatic phase_stall();
    phase_start("stall of a lone flit");
    set_sinks(100);
    forced_out = -1;
    spread_out = 0;
    req_rate   = 0;
    rsp_rate   = 0;
    traffic_on = 0;
    run(8);
    // the flit is driven for the cycle that follows the tick
    for (int i = 0; i < int'(NumSms); i++) begin
      int out = int'($urandom % NumSlices);
      tick();
      req_in[i]       = make_req(i, out, req_board.next_seq(i, out));
      req_in_valid[i] = 1'b1;
      req_source[i].send();
      req_board.sent(i, out, req_in[i], cycle);
      for (int k = 0; k < 6; k++) begin
        tick();
        if (req_stall) error($sformatf("stall asserted for the lone flit of sm %0d", i));
      end
    end
    drain();
    check_bounds();
    phase_end("stall of a lone flit");
  endtask

  initial begin
    void'($urandom(SEED));
    done = 0;
    passed = 0;
    failed = 0;
    other_errors = 0;
    cycle = 0;
    req_delivered = 0;
    rsp_delivered = 0;
    forced_out = -1;
    spread_out = 0;
    rotate_out = 0;
    traffic_on = 0;
    hot_percent = 0;
    req_rate = 0;
    rsp_rate = 0;
    req_board = new({NAME, " request"}, Latency);
    rsp_board = new({NAME, " response"}, Latency);
    foreach (req_source[i])
    req_source[i] = new($sformatf("%s sm %0d", NAME, i), CFG.xbar_buf_depth);
    foreach (rsp_source[i]) begin
      rsp_source[i] = new($sformatf("%s slice %0d", NAME, i), CFG.xbar_buf_depth);
    end
    foreach (req_sink[o])
    req_sink[o] = new($sformatf("%s slice %0d queue", NAME, o), CFG.l2_in_depth);
    req_in_valid   = '0;
    rsp_in_valid   = '0;
    req_out_credit = '0;
    foreach (req_in[i]) req_in[i] = '0;
    foreach (rsp_in[i]) rsp_in[i] = '0;

    rst_n = 1'b0;
    run(4);
    rst_n = 1'b1;

    phase_reset_granted();
    phase_stall();
    phase_random();
    phase_credit();
    phase_saturation();
    phase_hotspot();
    phase_reset();
    done = 1;
  end

endmodule
