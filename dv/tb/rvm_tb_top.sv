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

  always #5 clk = ~clk;

  rvm_tb_env   env;
  rvm_tb_tests tests;
  rvm_tb_feature_tests features;
  rvm_tb_stress_tests stress;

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
  endtask

  // outputs of the design
  task automatic collect_outputs();
    for (int i = 0; i < NS; i++) begin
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
    env.reset_request = 10;
    tests = new(env);
    features = new(env, tests);
    tests.suites.push_back(features);
    stress = new(env, features);
    tests.suites.push_back(stress);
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
