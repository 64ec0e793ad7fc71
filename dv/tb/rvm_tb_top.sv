module rvm_tb_top;
  import rvm_pkg::*;
  import rvm_tb_pkg::*;

`ifdef RVM_TB_FULL
  localparam rvm_cfg_t CFG = RVM_CFG_DEFAULT;
`else
  localparam rvm_cfg_t CFG = RVM_CFG_SMALL;
`endif
  localparam int NS = CFG.num_sms;
  localparam int NP = CFG.num_ports;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic [NS-1:0] sm_req_valid;
  logic [NS-1:0] sm_req_ready;
  rvm_sm_req_t sm_req[NS];
  logic [NS-1:0] sm_rsp_valid;
  logic [NS-1:0] sm_rsp_ready;
  rvm_sm_rsp_t sm_rsp[NS];

  logic [NP-1:0] axi_aw_valid;
  logic [NP-1:0] axi_aw_ready;
  rvm_axi_aw_t axi_aw[NP];
  logic [NP-1:0] axi_w_valid;
  logic [NP-1:0] axi_w_ready;
  rvm_axi_w_t axi_w[NP];
  logic [NP-1:0] axi_b_valid;
  logic [NP-1:0] axi_b_ready;
  rvm_axi_b_t axi_b[NP];
  logic [NP-1:0] axi_ar_valid;
  logic [NP-1:0] axi_ar_ready;
  rvm_axi_ar_t axi_ar[NP];
  logic [NP-1:0] axi_r_valid;
  logic [NP-1:0] axi_r_ready;
  rvm_axi_r_t axi_r[NP];

  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [RVM_APB_ADDR_W-1:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;
  logic irq;

  rvm_mss #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .sm_req_valid(sm_req_valid),
      .sm_req_ready(sm_req_ready),
      .sm_req(sm_req),
      .sm_rsp_valid(sm_rsp_valid),
      .sm_rsp_ready(sm_rsp_ready),
      .sm_rsp(sm_rsp),
      .axi_aw_valid(axi_aw_valid),
      .axi_aw_ready(axi_aw_ready),
      .axi_aw(axi_aw),
      .axi_w_valid(axi_w_valid),
      .axi_w_ready(axi_w_ready),
      .axi_w(axi_w),
      .axi_b_valid(axi_b_valid),
      .axi_b_ready(axi_b_ready),
      .axi_b(axi_b),
      .axi_ar_valid(axi_ar_valid),
      .axi_ar_ready(axi_ar_ready),
      .axi_ar(axi_ar),
      .axi_r_valid(axi_r_valid),
      .axi_r_ready(axi_r_ready),
      .axi_r(axi_r),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_pready(apb_pready),
      .apb_prdata(apb_prdata),
      .apb_pslverr(apb_pslverr),
      .irq(irq)
  );

  localparam realtime ClockPeriod = 10ns;

  always #(ClockPeriod / 2) clk = ~clk;

  rvm_tb_env   env;
  rvm_tb_tests tests;
  rvm_tb_feature_tests features;
  rvm_tb_stress_tests stress;
  rvm_tb_wait_tests waits;
  rvm_tb_contain_tests contain;
  rvm_tb_scrub_tests scrub;
  rvm_tb_port_rule_tests port_rules;

`ifndef RVM_TB_NO_PROBE
  // L2 entries in which each line is found, so that a test can tie a tag record to its line. The
  // probe reads nets of the slice only, which stay in place when its units are netlists.
  for (genvar slice = 0; slice < CFG.num_slices; slice++) begin : g_entry_probe
    always @(posedge clk) begin
      if (env != null && env.entry_watch && dut.g_slice[slice].u_slice.decide_valid
          && dut.g_slice[slice].u_slice.lookup_hit) begin
        for (int way = 0; way < CFG.l2_ways; way++) begin
          if (dut.g_slice[slice].u_slice.way_line[way] == dut.g_slice[slice].u_slice.t_line) begin
            env.line_entries[longint'(dut.g_slice[slice].u_slice.t_line)][
                int'(dut.g_slice[slice].u_slice.t_set_decide) * CFG.l2_ways + way] = 1;
          end
        end
      end
    end
  end
`endif

  // one broken port rule, selected by +port_fault
  string port_fault = "";
  int port_fault_index;
  longint unsigned port_fault_cycle;
  logic [NS-1:0] sm_req_held;

  // inputs toward the design
  task automatic apply_inputs();
    rst_n = env.rst_n;
    for (int i = 0; i < NS; i++) begin
      sm_req_valid[i] = env.sms[i].req_valid;
      sm_req[i] = env.sms[i].req;
      sm_rsp_ready[i] = env.sms[i].rsp_ready;
    end
    for (int i = 0; i < NP; i++) begin
      axi_aw_ready[i] = env.axis[i].aw_ready;
      axi_w_ready[i] = env.axis[i].w_ready;
      axi_ar_ready[i] = env.axis[i].ar_ready;
      axi_r_valid[i] = env.axis[i].r_valid;
      axi_r[i] = env.axis[i].r;
      axi_b_valid[i] = env.axis[i].b_valid;
      axi_b[i] = env.axis[i].b;
    end
    apb_psel = env.apb.psel;
    apb_penable = env.apb.penable;
    apb_pwrite = env.apb.pwrite;
    apb_paddr = env.apb.paddr;
    apb_pwdata = env.apb.pwdata;
    apb_pstrb = env.apb.pstrb;
    apb_pprot = 3'b000;
    if (env.port_fault_pending) break_port_rule();
  endtask

  // The fault is applied to the port only, for one cycle, so the SM, memory and APB models keep
  // their own state and the next cycle drives the port correctly again. A request is taken as
  // held when valid was high and ready low at the last edge.
  task automatic break_port_rule();
    int i = port_fault_index;
    if (env.in_reset || env.cycle < port_fault_cycle) return;

    case (port_fault)
      "sm_req_valid": begin
        if (!sm_req_held[i]) return;
        sm_req_valid[i] = 1'b0;
      end
      "sm_req_warp", "sm_req_tag", "sm_req_op", "sm_req_space", "sm_req_size", "sm_req_scope",
          "sm_req_policy", "sm_req_sys_shared", "sm_req_amo", "sm_req_sem", "sm_req_lane_mask",
          "sm_req_addr", "sm_req_data", "sm_req_compare", "sm_req_unused": begin
        if (!sm_req_held[i]) return;
        sm_req[i] = flipped_request(sm_req[i], port_fault.substr(7, port_fault.len() - 1));
      end

      "axi_r_exokay": begin
        if (!axi_r_valid[i]) return;
        axi_r[i].resp = AXI_EXOKAY;
      end
      "axi_r_id": begin
        if (axi_r_valid[i]) return;
        axi_r_valid[i] = 1'b1;
        axi_r[i] = '0;
        axi_r[i].id = 8'(free_read_id(i));
        axi_r[i].last = 1'b1;
      end
      "axi_r_last_early": begin
        if (!axi_r_valid[i] || axi_r[i].last) return;
        axi_r[i].last = 1'b1;
      end
      "axi_r_last_missing": begin
        if (!axi_r_valid[i] || !axi_r[i].last) return;
        axi_r[i].last = 1'b0;
      end
      "axi_b_id": begin
        if (axi_b_valid[i]) return;
        axi_b_valid[i] = 1'b1;
        axi_b[i] = '0;
        axi_b[i].id = 8'(free_write_id(i));
      end
      "axi_b_exokay": begin
        if (!axi_b_valid[i]) return;
        axi_b[i].resp = AXI_EXOKAY;
      end

      "apb_penable": begin
        if (apb_psel || apb_penable) return;
        apb_penable = 1'b1;
        apb_pwrite = 1'b1;
        apb_paddr = CSR_IRQ_ENABLE;
        apb_pwdata = '1;
        apb_pstrb = 4'hF;
      end
      "apb_setup_skipped": begin
        if (apb_psel || apb_penable) return;
        apb_psel = 1'b1;
        apb_penable = 1'b1;
        apb_pwrite = 1'b0;
        apb_paddr = CSR_ID;
      end
      "apb_paddr": begin
        if (!(apb_psel && apb_penable)) return;
        apb_paddr[2] = !apb_paddr[2];
      end
      "apb_pwrite": begin
        if (!(apb_psel && apb_penable)) return;
        apb_pwrite = !apb_pwrite;
      end
      "apb_pwdata": begin
        if (!(apb_psel && apb_penable && apb_pwrite)) return;
        apb_pwdata[0] = !apb_pwdata[0];
      end

      // A read is set up in the cycle in which rst_n rises, so its access phase meets the wait
      // state of the last cycle of the synchronized reset, and is dropped in the next cycle.
      "apb_psel_held": begin
        if (env.since_reset > 2) return;
        apb_psel = 1'b1;
        apb_penable = env.since_reset == 1;
        apb_pwrite = 1'b0;
        apb_paddr = CSR_ID;
        if (env.since_reset < 2) return;
        apb_psel = 1'b0;
        apb_penable = 1'b0;
      end

      default: $fatal(1, "unknown port fault %s", port_fault);
    endcase

    env.port_fault_pending = 0;
    $display("port fault %s on %0d at time %0t, cycle %0d, clock period %0t", port_fault, i, $time,
             env.cycle, ClockPeriod);
  endtask

  // the highest read and write ids that the memory model holds no burst of
  function automatic int free_read_id(int port);
    bit busy[int];
    int found = -1;
    foreach (env.axis[port].reads[k]) busy[int'(env.axis[port].reads[k].id)] = 1;
    for (int id = int'(env.rd_ids) - 1; id >= 0 && found < 0; id--) if (!busy.exists(id)) found = id;
    if (found < 0) $fatal(1, "every read id outstanding");
    return found;
  endfunction

  function automatic int free_write_id(int port);
    bit busy[int];
    int found = -1;
    foreach (env.axis[port].aws[k]) busy[int'(env.axis[port].aws[k].id)] = 1;
    foreach (env.axis[port].bq[k]) busy[int'(env.axis[port].bq[k].id)] = 1;
    for (int id = int'(env.wr_ids) - 1; id >= 0 && found < 0; id--) if (!busy.exists(id)) found = id;
    if (found < 0) $fatal(1, "every write id outstanding");
    return found;
  endfunction

  // one bit of one field, or of a field that the request's operation ignores
  function automatic rvm_sm_req_t flipped_request(rvm_sm_req_t req, string field);
    case (field)
      "warp": req.warp[0] = !req.warp[0];
      "tag": req.tag[0] = !req.tag[0];
      "op": req.op = rvm_op_e'(req.op ^ 3'd1);
      "space": req.space = rvm_space_e'(req.space ^ 1'b1);
      "size": req.size[0] = !req.size[0];
      "scope": req.scope = rvm_scope_e'(req.scope ^ 2'd1);
      "policy": req.policy = rvm_policy_e'(req.policy ^ 2'd1);
      "sys_shared": req.sys_shared = !req.sys_shared;
      "amo": req.amo = rvm_amo_e'(req.amo ^ 4'd1);
      "sem": req.sem = rvm_sem_e'(req.sem ^ 2'd1);
      "lane_mask": req.lane_mask[0] = !req.lane_mask[0];
      "addr": req.lane[0].addr[0] = !req.lane[0].addr[0];
      "data": req.lane[0].data[0] = !req.lane[0].data[0];
      "compare": req.lane[0].compare[0] = !req.lane[0].compare[0];
      "unused":
      if (req.op == RVM_OP_ATOMIC) req.sem = rvm_sem_e'(req.sem ^ 2'd1);
      else req.lane[0].compare[0] = !req.lane[0].compare[0];
      default: $fatal(1, "unknown request field %s", field);
    endcase
    return req;
  endfunction

  // outputs of the design
  task automatic collect_outputs();
    for (int i = 0; i < NS; i++) begin
      sm_req_held[i] = sm_req_valid[i] && !sm_req_ready[i];
      env.sms[i].req_ready_in = sm_req_ready[i];
      env.sms[i].rsp_valid_in = sm_rsp_valid[i];
      env.sms[i].rsp_in = sm_rsp[i];
    end
    for (int i = 0; i < NP; i++) begin
      env.axis[i].aw_valid_in = axi_aw_valid[i];
      env.axis[i].aw_in = axi_aw[i];
      env.axis[i].w_valid_in = axi_w_valid[i];
      env.axis[i].w_in = axi_w[i];
      env.axis[i].b_ready_in = axi_b_ready[i];
      env.axis[i].ar_valid_in = axi_ar_valid[i];
      env.axis[i].ar_in = axi_ar[i];
      env.axis[i].r_ready_in = axi_r_ready[i];
    end
    env.apb.pready_in  = apb_pready;
    env.apb.prdata_in  = apb_prdata;
    env.apb.pslverr_in = apb_pslverr;
`ifndef RVM_TB_NO_PROBE
    for (int i = 0; i < 2 * NS; i++) begin
      env.probe_valid[i] = dut.l1_rsp_valid[i];
      env.probe_flit[i]  = dut.l1_rsp[i];
    end
`endif
  endtask

  initial begin
    string name;
    longint unsigned seed;
    longint unsigned max_cycles;
    if (!$value$plusargs("test=%s", name)) name = "single_access";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    void'($value$plusargs("port_fault=%s", port_fault));
    if (!$value$plusargs("port_fault_index=%d", port_fault_index)) port_fault_index = 0;
    if (!$value$plusargs("port_fault_cycle=%d", port_fault_cycle)) port_fault_cycle = 0;
    env = new(
        NS,
        CFG.num_slices,
        NP,
        CFG.num_warps,
        CFG.l2_sets,
        CFG.rd_ids,
        CFG.rd_sectors,
        CFG.wr_ids,
        seed
    );
    env.test_name = name;
`ifndef RVM_TB_NO_PROBE
    env.entry_probe = 1;
`endif
    env.reset_request = 10;
    env.port_fault_pending = port_fault != "";
    tests = new(env);
    features = new(env, tests);
    tests.suites.push_back(features);
    stress = new(env, features);
    tests.suites.push_back(stress);
    waits = new(env, features);
    tests.suites.push_back(waits);
    contain = new(env, features);
    tests.suites.push_back(contain);
    scrub = new(env, features);
    tests.suites.push_back(scrub);
    port_rules = new(env, features);
    tests.suites.push_back(port_rules);
    $display("test %s seed %0d, %0d SMs, %0d slices, %0d ports", name, seed, NS, CFG.num_slices,
             NP);
    #1;
    env.drive();
    apply_inputs();
    fork
      tests.run(name);
    join_none
    forever begin
      @(negedge clk);
      env.drive();
      apply_inputs();
      #1;
      collect_outputs();
      env.sample(irq);
      env.trigger();
      if (env.cycle > max_cycles) begin
        $display("test-top: %s FAIL, cycle limit %0d reached", name, max_cycles);
        $fatal(1, "cycle limit");
      end
    end
  end

endmodule
