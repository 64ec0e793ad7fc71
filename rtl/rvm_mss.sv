module rvm_mss
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG      = RVM_CFG_DEFAULT,
    parameter type      sm_req_t = rvm_sm_req_t,
    parameter type      sm_rsp_t = rvm_sm_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // sm ports
    input  logic    [CFG.num_sms-1:0] sm_req_valid,
    output logic    [CFG.num_sms-1:0] sm_req_ready,
    input  sm_req_t                   sm_req      [CFG.num_sms],
    output logic    [CFG.num_sms-1:0] sm_rsp_valid,
    input  logic    [CFG.num_sms-1:0] sm_rsp_ready,
    output sm_rsp_t                   sm_rsp      [CFG.num_sms],

    // axi4 memory ports
    output logic        [CFG.num_ports-1:0] axi_aw_valid,
    input  logic        [CFG.num_ports-1:0] axi_aw_ready,
    output rvm_axi_aw_t                     axi_aw      [CFG.num_ports],
    output logic        [CFG.num_ports-1:0] axi_w_valid,
    input  logic        [CFG.num_ports-1:0] axi_w_ready,
    output rvm_axi_w_t                      axi_w       [CFG.num_ports],
    input  logic        [CFG.num_ports-1:0] axi_b_valid,
    output logic        [CFG.num_ports-1:0] axi_b_ready,
    input  rvm_axi_b_t                      axi_b       [CFG.num_ports],
    output logic        [CFG.num_ports-1:0] axi_ar_valid,
    input  logic        [CFG.num_ports-1:0] axi_ar_ready,
    output rvm_axi_ar_t                     axi_ar      [CFG.num_ports],
    input  logic        [CFG.num_ports-1:0] axi_r_valid,
    output logic        [CFG.num_ports-1:0] axi_r_ready,
    input  rvm_axi_r_t                      axi_r       [CFG.num_ports],

    // apb4 control
    input  logic                      apb_psel,
    input  logic                      apb_penable,
    input  logic                      apb_pwrite,
    input  logic [RVM_APB_ADDR_W-1:0] apb_paddr,
    input  logic [              31:0] apb_pwdata,
    input  logic [               3:0] apb_pstrb,
    input  logic [               2:0] apb_pprot,
    output logic                      apb_pready,
    output logic [              31:0] apb_prdata,
    output logic                      apb_pslverr,

    output logic irq
);

  localparam int unsigned NumSms = CFG.num_sms;
  localparam int unsigned NumSlices = CFG.num_slices;
  localparam int unsigned NumPorts = CFG.num_ports;
  localparam int unsigned NumErrSources = NumSms + NumSlices;
  localparam int unsigned RecordLostW = $clog2(NumErrSources * ((1 << RVM_ERR_DROP_W) - 1) + 1);
  localparam int unsigned MaintErrorW = 16;
  localparam int unsigned ScrubIntervalW = 16;

  logic                                       rst_n_sync;

  // l1 side
  logic             [        NumSms-1:0]      l1_req_valid;
  rvm_req_flit_t                              l1_req                [       NumSms];
  logic             [        NumSms-1:0]      l1_req_credit;
  logic             [      2*NumSms-1:0]      l1_rsp_valid;
  rvm_rsp_flit_t                              l1_rsp                [     2*NumSms];
  logic             [        NumSms-1:0]      l1_idle;
  logic                                       l2_ready;

  // slice side
  logic             [     NumSlices-1:0]      slice_req_valid;
  rvm_req_flit_t                              slice_req             [    NumSlices];
  logic             [     NumSlices-1:0]      slice_req_credit;
  logic             [     NumSlices-1:0]      slice_rsp_valid;
  rvm_rsp_flit_t                              slice_rsp             [    NumSlices];
  logic             [     NumSlices-1:0]      slice_rsp_credit;
  logic             [     NumSlices-1:0]      slice_init_done;

  // slice to memory port
  logic             [     NumSlices-1:0]      rd_req_valid;
  logic             [     NumSlices-1:0]      rd_req_ready;
  rvm_mem_rd_req_t                            rd_req                [    NumSlices];
  logic             [     NumSlices-1:0]      rd_rsp_valid;
  rvm_mem_rd_rsp_t                            rd_rsp                [    NumSlices];
  logic             [     NumSlices-1:0]      wr_req_valid;
  logic             [     NumSlices-1:0]      wr_req_ready;
  rvm_mem_wr_req_t                            wr_req                [    NumSlices];
  logic             [     NumSlices-1:0]      wr_data_valid;
  logic             [     NumSlices-1:0]      wr_data_ready;
  rvm_mem_wr_data_t                           wr_data               [    NumSlices];
  logic             [     NumSlices-1:0]      wr_rsp_valid;
  rvm_mem_wr_rsp_t                            wr_rsp                [    NumSlices];

  // modes and error records
  logic             [        NumSms-1:0]      mode_request;
  logic             [        NumSms-1:0]      mode_applied;
  logic             [        NumSms-1:0][2:0] carve_ways_shadow;
  rvm_addr_t                                  aperture_base_shadow;
  rvm_addr_t                                  aperture_limit_shadow;
  logic                                       hash_select;
  logic                                       hash_request;
  logic             [ NumErrSources-1:0]      err_src_valid;
  logic             [ NumErrSources-1:0]      err_src_ready;
  rvm_err_rec_t                               err_src               [NumErrSources];
  rvm_err_drop_t                              err_src_dropped       [NumErrSources];
  logic                                       err_valid;
  logic                                       err_ready;
  rvm_err_rec_t                               err_rec;
  logic             [   RecordLostW-1:0]      err_lost;

  // maintenance
  logic                                       maint_start;
  rvm_maint_op_e                              maint_op;
  rvm_line_t                                  maint_range_base;
  rvm_line_t                                  maint_range_limit;
  logic                                       maint_done;
  logic             [   MaintErrorW-1:0]      maint_errors;
  logic                                       maint_hold;
  logic             [        NumSms-1:0]      l1_drained;
  logic                                       sweep_start;
  rvm_sweep_cmd_t                             sweep_cmd;
  logic             [     NumSlices-1:0]      slice_sweep_busy;
  logic             [     NumSlices-1:0]      slice_sweep_error;
  logic             [ScrubIntervalW-1:0]      scrub_interval;

  // event increments
  rvm_l1_events_t                             l1_events             [       NumSms];
  rvm_l2_events_t                             slice_events          [    NumSlices];
  logic             [      NumPorts-1:0]      axi_read_beat;
  logic             [      NumPorts-1:0]      axi_write_beat;
  logic                                       xbar_stall;

  rvm_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_sync)
  );

  assign l2_ready = &slice_init_done;

  // l1 per sm
  for (genvar sm = 0; sm < NumSms; sm++) begin : g_l1
    rvm_l1 #(
        .CFG     (CFG),
        .sm_req_t(sm_req_t),
        .sm_rsp_t(sm_rsp_t)
    ) u_l1 (
        .clk                  (clk),
        .rst_n                (rst_n_sync),
        .sm_id                (RVM_SM_W'(sm)),
        .l2_ready             (l2_ready),
        .sm_req_valid         (sm_req_valid[sm]),
        .sm_req_ready         (sm_req_ready[sm]),
        .sm_req               (sm_req[sm]),
        .sm_rsp_valid         (sm_rsp_valid[sm]),
        .sm_rsp_ready         (sm_rsp_ready[sm]),
        .sm_rsp               (sm_rsp[sm]),
        .mode_request         (mode_request[sm]),
        .mode_applied         (mode_applied[sm]),
        .carve_ways_shadow    (carve_ways_shadow[sm]),
        .aperture_base_shadow (aperture_base_shadow),
        .aperture_limit_shadow(aperture_limit_shadow),
        .maint_hold           (maint_hold),
        .drained              (l1_drained[sm]),
        .hash_select          (hash_select),
        .net_req_valid        (l1_req_valid[sm]),
        .net_req              (l1_req[sm]),
        .net_req_credit       (l1_req_credit[sm]),
        .net_rsp_valid        (l1_rsp_valid[2*sm+:2]),
        .net_rsp              (l1_rsp[2*sm+:2]),
        .err_valid            (err_src_valid[sm]),
        .err_ready            (err_src_ready[sm]),
        .err                  (err_src[sm]),
        .err_dropped          (err_src_dropped[sm]),
        .events               (l1_events[sm]),
        .idle                 (l1_idle[sm])
    );
  end

  rvm_xbar #(
      .CFG(CFG)
  ) u_xbar (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .req_in_valid  (l1_req_valid),
      .req_in        (l1_req),
      .req_in_credit (l1_req_credit),
      .req_out_valid (slice_req_valid),
      .req_out       (slice_req),
      .req_out_credit(slice_req_credit),
      .rsp_in_valid  (slice_rsp_valid),
      .rsp_in        (slice_rsp),
      .rsp_in_credit (slice_rsp_credit),
      .rsp_out_valid (l1_rsp_valid),
      .rsp_out       (l1_rsp),
      .stall         (xbar_stall)
  );

  // l2 slices
  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_slice
    rvm_l2_slice #(
        .CFG(CFG)
    ) u_slice (
        .clk           (clk),
        .rst_n         (rst_n_sync),
        .slice_id      (RVM_SLICE_W'(slice)),
        .init_done     (slice_init_done[slice]),
        .req_valid     (slice_req_valid[slice]),
        .req           (slice_req[slice]),
        .req_credit    (slice_req_credit[slice]),
        .rsp_valid     (slice_rsp_valid[slice]),
        .rsp           (slice_rsp[slice]),
        .rsp_credit    (slice_rsp_credit[slice]),
        .rd_req_valid  (rd_req_valid[slice]),
        .rd_req_ready  (rd_req_ready[slice]),
        .rd_req        (rd_req[slice]),
        .rd_rsp_valid  (rd_rsp_valid[slice]),
        .rd_rsp        (rd_rsp[slice]),
        .wr_req_valid  (wr_req_valid[slice]),
        .wr_req_ready  (wr_req_ready[slice]),
        .wr_req        (wr_req[slice]),
        .wr_data_valid (wr_data_valid[slice]),
        .wr_data_ready (wr_data_ready[slice]),
        .wr_data       (wr_data[slice]),
        .wr_rsp_valid  (wr_rsp_valid[slice]),
        .wr_rsp        (wr_rsp[slice]),
        .err_valid     (err_src_valid[NumSms+slice]),
        .err_ready     (err_src_ready[NumSms+slice]),
        .err           (err_src[NumSms+slice]),
        .err_dropped   (err_src_dropped[NumSms+slice]),
        .sweep_start   (sweep_start),
        .sweep_cmd     (sweep_cmd),
        .sweep_busy    (slice_sweep_busy[slice]),
        .scrub_interval(scrub_interval),
        .events        (slice_events[slice])
    );
  end

  // memory ports, slices 2k and 2k+1 on port k
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    rvm_mem_port #(
        .CFG(CFG)
    ) u_port (
        .clk          (clk),
        .rst_n        (rst_n_sync),
        .rd_req_valid (rd_req_valid[2*port+:2]),
        .rd_req_ready (rd_req_ready[2*port+:2]),
        .rd_req       (rd_req[2*port+:2]),
        .rd_rsp_valid (rd_rsp_valid[2*port+:2]),
        .rd_rsp       (rd_rsp[2*port+:2]),
        .wr_req_valid (wr_req_valid[2*port+:2]),
        .wr_req_ready (wr_req_ready[2*port+:2]),
        .wr_req       (wr_req[2*port+:2]),
        .wr_data_valid(wr_data_valid[2*port+:2]),
        .wr_data_ready(wr_data_ready[2*port+:2]),
        .wr_data      (wr_data[2*port+:2]),
        .wr_rsp_valid (wr_rsp_valid[2*port+:2]),
        .wr_rsp       (wr_rsp[2*port+:2]),
        .axi_aw_valid (axi_aw_valid[port]),
        .axi_aw_ready (axi_aw_ready[port]),
        .axi_aw       (axi_aw[port]),
        .axi_w_valid  (axi_w_valid[port]),
        .axi_w_ready  (axi_w_ready[port]),
        .axi_w        (axi_w[port]),
        .axi_b_valid  (axi_b_valid[port]),
        .axi_b_ready  (axi_b_ready[port]),
        .axi_b        (axi_b[port]),
        .axi_ar_valid (axi_ar_valid[port]),
        .axi_ar_ready (axi_ar_ready[port]),
        .axi_ar       (axi_ar[port]),
        .axi_r_valid  (axi_r_valid[port]),
        .axi_r_ready  (axi_r_ready[port]),
        .axi_r        (axi_r[port])
    );
  end

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_sweep_error
    assign slice_sweep_error[slice] = slice_events[slice].maint_error;
  end

  // idle has no user at the top since the maintenance drain uses drained
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_idle;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_idle = ^l1_idle;

  // beats counted at the axi handshakes
  assign axi_read_beat = axi_r_valid & axi_r_ready;
  assign axi_write_beat = axi_w_valid & axi_w_ready;

  // maintenance sequencer and slice hash
  rvm_maint #(
      .CFG(CFG)
  ) u_maint (
      .clk         (clk),
      .rst_n       (rst_n_sync),
      .start       (maint_start),
      .op          (maint_op),
      .range_base  (maint_range_base),
      .range_limit (maint_range_limit),
      .hash_request(hash_request),
      .done        (maint_done),
      .errors      (maint_errors),
      .maint_hold  (maint_hold),
      .l1_drained  (l1_drained),
      .hash_select (hash_select),
      .sweep_start (sweep_start),
      .sweep_cmd   (sweep_cmd),
      .sweep_busy  (slice_sweep_busy),
      .sweep_error (slice_sweep_error)
  );

  // control, status and error records
  rvm_err_log #(
      .SOURCES(NumErrSources)
  ) u_err_log (
      .clk       (clk),
      .rst_n     (rst_n_sync),
      .in_valid  (err_src_valid),
      .in_ready  (err_src_ready),
      .in_rec    (err_src),
      .in_dropped(err_src_dropped),
      .out_valid (err_valid),
      .out_ready (err_ready),
      .out_rec   (err_rec),
      .lost      (err_lost)
  );

  rvm_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .psel                 (apb_psel),
      .penable              (apb_penable),
      .pwrite               (apb_pwrite),
      .paddr                (apb_paddr),
      .pwdata               (apb_pwdata),
      .pstrb                (apb_pstrb),
      .pprot                (apb_pprot),
      .pready               (apb_pready),
      .prdata               (apb_prdata),
      .pslverr              (apb_pslverr),
      .mode_request         (mode_request),
      .mode_applied         (mode_applied),
      .carve_ways_shadow    (carve_ways_shadow),
      .aperture_base_shadow (aperture_base_shadow),
      .aperture_limit_shadow(aperture_limit_shadow),
      .maint_start          (maint_start),
      .maint_op             (maint_op),
      .maint_range_base     (maint_range_base),
      .maint_range_limit    (maint_range_limit),
      .maint_done           (maint_done),
      .maint_errors         (maint_errors),
      .hash_request         (hash_request),
      .hash_active          (hash_select),
      .scrub_interval       (scrub_interval),
      .l1_events            (l1_events),
      .l2_events            (slice_events),
      .axi_read_beat        (axi_read_beat),
      .axi_write_beat       (axi_write_beat),
      .xbar_stall           (xbar_stall),
      .err_valid            (err_valid),
      .err_ready            (err_ready),
      .err                  (err_rec),
      .err_lost             (err_lost),
      .irq                  (irq)
  );

`ifndef SYNTHESIS
  localparam int unsigned WriteIdW = 5;

  logic [NumPorts-1:0][(1 << RVM_AXI_ID_W)-1:0] read_busy;
  logic [NumPorts-1:0][(1 << WriteIdW)-1:0] write_busy;
  logic [NumPorts-1:0][CFG.wr_ids-1:0][7:0] write_len;
  logic [NumPorts-1:0][$clog2(CFG.wr_ids)-1:0] aw_tail;
  logic [NumPorts-1:0][$clog2(CFG.wr_ids)-1:0] w_head;
  logic [NumPorts-1:0][$clog2(CFG.wr_ids):0] w_ahead;
  logic [NumPorts-1:0][7:0] w_beat;

  // outstanding axi ids and the aw order that w follows
  for (genvar port = 0; port < NumPorts; port++) begin : g_axi_track
    logic aw_take;
    logic w_last_take;
    assign aw_take = axi_aw_valid[port] && axi_aw_ready[port];
    assign w_last_take = axi_w_valid[port] && axi_w_ready[port] && axi_w[port].last;

    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        read_busy[port]  <= '0;
        write_busy[port] <= '0;
        write_len[port]  <= '0;
        aw_tail[port]    <= '0;
        w_head[port]     <= '0;
        w_ahead[port]    <= '0;
        w_beat[port]     <= '0;
      end else begin
        if (axi_ar_valid[port] && axi_ar_ready[port]) read_busy[port][axi_ar[port].id] <= 1'b1;
        if (axi_r_valid[port] && axi_r_ready[port] && axi_r[port].last)
          read_busy[port][axi_r[port].id] <= 1'b0;
        if (aw_take) begin
          write_busy[port][axi_aw[port].id[WriteIdW-1:0]] <= 1'b1;
          write_len[port][aw_tail[port]] <= axi_aw[port].len;
          aw_tail[port] <= aw_tail[port] + 1'b1;
        end
        if (axi_b_valid[port] && axi_b_ready[port])
          write_busy[port][axi_b[port].id[WriteIdW-1:0]] <= 1'b0;
        if (axi_w_valid[port] && axi_w_ready[port]) begin
          w_beat[port] <= axi_w[port].last ? '0 : w_beat[port] + 1'b1;
        end
        if (w_last_take) w_head[port] <= w_head[port] + 1'b1;
        w_ahead[port] <= w_ahead[port] + ($clog2(CFG.wr_ids) + 1)'(aw_take)
            - ($clog2(CFG.wr_ids) + 1)'(w_last_take);
      end
    end
  end

  // sm ports hold valid and payload until the transfer
  for (genvar sm = 0; sm < NumSms; sm++) begin : g_sm_checks
    sm_req_t req_seen;
    sm_rsp_t rsp_seen;
    assign req_seen = sm_req[sm];
    assign rsp_seen = sm_rsp[sm];

    assert property (@(posedge clk) disable iff (!rst_n_sync)
        sm_rsp_valid[sm] && !sm_rsp_ready[sm] |=> sm_rsp_valid[sm] && $stable(rsp_seen))
    else $error("rvm_mss: sm %0d response changed before ready", sm);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        sm_req_valid[sm] && !sm_req_ready[sm] |=> sm_req_valid[sm] && $stable(req_seen))
    else $error("rvm_mss: sm %0d request changed before ready", sm);
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_axi_checks
    rvm_axi_aw_t aw_seen;
    rvm_axi_w_t  w_seen;
    rvm_axi_ar_t ar_seen;
    rvm_axi_b_t  b_seen;
    rvm_axi_r_t  r_seen;
    assign aw_seen = axi_aw[port];
    assign w_seen  = axi_w[port];
    assign ar_seen = axi_ar[port];
    assign b_seen  = axi_b[port];
    assign r_seen  = axi_r[port];

    // channels hold valid and payload until ready
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_aw_valid[port] && !axi_aw_ready[port] |=> axi_aw_valid[port] && $stable(aw_seen))
    else $error("rvm_mss: port %0d aw changed before ready", port);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_w_valid[port] && !axi_w_ready[port] |=> axi_w_valid[port] && $stable(w_seen))
    else $error("rvm_mss: port %0d w changed before ready", port);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_ar_valid[port] && !axi_ar_ready[port] |=> axi_ar_valid[port] && $stable(ar_seen))
    else $error("rvm_mss: port %0d ar changed before ready", port);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_b_valid[port] && !axi_b_ready[port] |=> axi_b_valid[port] && $stable(b_seen))
    else $error("rvm_mss: port %0d memory changed b before ready", port);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_r_valid[port] && !axi_r_ready[port] |=> axi_r_valid[port] && $stable(r_seen))
    else $error("rvm_mss: port %0d memory changed r before ready", port);
    assert property (@(posedge clk) disable iff (!rst_n_sync) axi_r_ready[port] && axi_b_ready[port])
    else $error("rvm_mss: port %0d response channel not ready", port);

    // bursts of one to four sectors inside one line
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_ar_valid[port] |-> axi_ar[port].len <= 8'd3 && axi_ar[port].size == RVM_AXI_SIZE_32B
        && axi_ar[port].burst == RVM_AXI_INCR && axi_ar[port].addr[4:0] == '0
        && 3'(axi_ar[port].addr[6:5]) + 3'(axi_ar[port].len) <= 3'd3)
    else $error("rvm_mss: port %0d read burst breaks the burst rules", port);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_aw_valid[port] |-> axi_aw[port].len <= 8'd3 && axi_aw[port].size == RVM_AXI_SIZE_32B
        && axi_aw[port].burst == RVM_AXI_INCR && axi_aw[port].addr[4:0] == '0
        && 3'(axi_aw[port].addr[6:5]) + 3'(axi_aw[port].len) <= 3'd3)
    else $error("rvm_mss: port %0d write burst breaks the burst rules", port);

    // ids unique among the transfers outstanding
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_ar_valid[port] |-> axi_ar[port].id < RVM_AXI_ID_W'(CFG.rd_ids)
        && !read_busy[port][axi_ar[port].id])
    else $error("rvm_mss: port %0d arid out of range or outstanding", port);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_aw_valid[port] |-> axi_aw[port].id[RVM_AXI_ID_W-1:WriteIdW] == '0
        && !write_busy[port][axi_aw[port].id[WriteIdW-1:0]])
    else $error("rvm_mss: port %0d awid out of range or outstanding", port);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_r_valid[port] |-> read_busy[port][axi_r[port].id])
    else $error("rvm_mss: port %0d memory returned r for no outstanding read", port);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_b_valid[port] |-> write_busy[port][axi_b[port].id[WriteIdW-1:0]])
    else $error("rvm_mss: port %0d memory returned b for no outstanding write", port);

    // w beats follow the aw order, wlast on the last beat of its burst
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_w_valid[port] && w_ahead[port] != '0 |->
        axi_w[port].last == (w_beat[port] == write_len[port][w_head[port]]))
    else $error("rvm_mss: port %0d wlast disagrees with awlen", port);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_w_valid[port] |-> w_beat[port] <= 8'd3)
    else $error("rvm_mss: port %0d more than four w beats in a burst", port);
  end

  // apb transfers take a setup phase, then an access phase with the same request
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      apb_psel && !apb_penable |=> apb_psel && apb_penable && $stable(apb_paddr)
      && $stable(apb_pwrite) && $stable(apb_pwdata) && $stable(apb_pstrb) && $stable(apb_pprot))
  else $error("rvm_mss: apb access phase differs from its setup phase");
  assert property (@(posedge clk) disable iff (!rst_n_sync) apb_pready)
  else $error("rvm_mss: apb wait state");

  initial begin
    assert (CFG.num_slices == 2 * CFG.num_ports)
    else $fatal(1, "rvm_mss: two slices per memory port");
    assert (CFG.num_lanes == RVM_LANES)
    else $fatal(1, "rvm_mss: lane count differs from the request type");
  end
`endif

endmodule
