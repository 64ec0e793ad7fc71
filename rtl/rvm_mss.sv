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

  // slice initialization and the axi beat counts
  rvm_mss_status #(
      .CFG(CFG)
  ) u_status (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .slice_init_done(slice_init_done),
      .l2_ready       (l2_ready),
      .axi_r_valid    (axi_r_valid),
      .axi_r_ready    (axi_r_ready),
      .axi_w_valid    (axi_w_valid),
      .axi_w_ready    (axi_w_ready),
      .axi_read_beat  (axi_read_beat),
      .axi_write_beat (axi_write_beat)
  );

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
  localparam int unsigned AxiIds = 1 << RVM_AXI_ID_W;
  localparam int unsigned WriteIdW = $clog2(CFG.wr_ids);
  localparam int unsigned OrderW = $clog2(CFG.wr_ids);
  localparam int unsigned ReadSectorW = $clog2(CFG.rd_sectors + RVM_SECTORS + 1);
  localparam logic [1:0] AxiExokay = 2'b01;

  // The hold checks compare against flop copies of the previous cycle, so that an input the
  // testbench changes between clock edges and an output of a flop are seen at the same edge.
  logic    [NumSms-1:0] req_held;
  logic    [NumSms-1:0] req_broken;
  sm_req_t              req_last   [NumSms];
  logic    [NumSms-1:0] rsp_held;
  sm_rsp_t              rsp_last   [NumSms];

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      req_held   <= '0;
      req_broken <= '0;
      rsp_held   <= '0;
    end else begin
      for (int sm = 0; sm < NumSms; sm++) begin
        req_held[sm]   <= sm_req_valid[sm] && !sm_req_ready[sm];
        req_broken[sm] <= req_held[sm] && !(sm_req_valid[sm] && sm_req[sm] == req_last[sm]);
        rsp_held[sm]   <= sm_rsp_valid[sm] && !sm_rsp_ready[sm];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int sm = 0; sm < NumSms; sm++) begin
      req_last[sm] <= sm_req[sm];
      rsp_last[sm] <= sm_rsp[sm];
    end
  end

  // sm ports
  for (genvar sm = 0; sm < NumSms; sm++) begin : g_sm_check
    assert property (@(posedge clk) disable iff (!rst_n_sync) !req_broken[sm])
    else $error("rvm_mss: sm %0d dropped or changed a request before sm_req_ready", sm);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        rsp_held[sm] |-> sm_rsp_valid[sm] && sm_rsp[sm] == rsp_last[sm])
    else $error("rvm_mss: sm %0d response dropped or changed before sm_rsp_ready", sm);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        sm_rsp_valid[sm] |-> sm_rsp[sm].beat_valid || sm_rsp[sm].fence_done != '0)
    else $error("rvm_mss: sm %0d response with neither a beat nor a fence completion", sm);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        sm_rsp_valid[sm] |-> (sm_rsp[sm].fence_error & ~sm_rsp[sm].fence_done) == '0)
    else $error("rvm_mss: sm %0d fence error without its completion", sm);
  end

  // axi ports
  for (genvar port = 0; port < NumPorts; port++) begin : g_axi_check
    logic                               aw_held;
    logic                               w_held;
    logic                               ar_held;
    rvm_axi_aw_t                        aw_last;
    rvm_axi_w_t                         w_last;
    rvm_axi_ar_t                        ar_last;
    logic                               aw_take;
    logic                               w_take;
    logic                               ar_take;
    logic                               r_done;
    logic                               b_take;
    logic        [     AxiIds-1:0]      read_busy;
    logic        [     AxiIds-1:0][1:0] read_len;
    logic        [     AxiIds-1:0][1:0] read_beat;
    logic        [ReadSectorW-1:0]      read_sectors;
    logic        [ReadSectorW-1:0]      sectors_freed;
    logic        [     AxiIds-1:0]      write_busy;
    logic        [ CFG.wr_ids-1:0][1:0] aw_len;
    logic        [ CFG.wr_ids-1:0][1:0] w_len;
    logic        [       OrderW:0]      aw_count;
    logic        [       OrderW:0]      w_count;
    logic        [       OrderW:0]      matched;
    logic                               match_now;
    logic        [            2:0]      w_beat;

    assign aw_take = axi_aw_valid[port] && axi_aw_ready[port];
    assign w_take = axi_w_valid[port] && axi_w_ready[port];
    assign ar_take = axi_ar_valid[port] && axi_ar_ready[port];
    assign r_done = axi_r_valid[port] && axi_r_ready[port] && axi_r[port].last &&
        read_busy[axi_r[port].id];
    assign b_take = axi_b_valid[port] && axi_b_ready[port];
    assign sectors_freed = r_done ? ReadSectorW'(read_len[axi_r[port].id]) + 1'b1 : '0;
    assign match_now = aw_count != matched && w_count != matched;

    always_ff @(posedge clk) begin
      aw_last <= axi_aw[port];
      w_last  <= axi_w[port];
      ar_last <= axi_ar[port];
    end

    // outstanding ids and sectors, and the aw and w burst lengths in order
    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        aw_held      <= 1'b0;
        w_held       <= 1'b0;
        ar_held      <= 1'b0;
        read_busy    <= '0;
        read_len     <= '0;
        read_beat    <= '0;
        read_sectors <= '0;
        write_busy   <= '0;
        aw_len       <= '0;
        w_len        <= '0;
        aw_count     <= '0;
        w_count      <= '0;
        matched      <= '0;
        w_beat       <= '0;
      end else begin
        aw_held <= axi_aw_valid[port] && !axi_aw_ready[port];
        w_held  <= axi_w_valid[port] && !axi_w_ready[port];
        ar_held <= axi_ar_valid[port] && !axi_ar_ready[port];

        if (r_done) read_busy[axi_r[port].id] <= 1'b0;
        if (axi_r_valid[port] && axi_r_ready[port]) begin
          read_beat[axi_r[port].id] <= axi_r[port].last ? '0 : read_beat[axi_r[port].id] + 1'b1;
        end
        if (ar_take) begin
          read_busy[axi_ar[port].id] <= 1'b1;
          read_len[axi_ar[port].id]  <= axi_ar[port].len[1:0];
        end
        read_sectors <= read_sectors - sectors_freed +
            (ar_take ? ReadSectorW'(axi_ar[port].len[1:0]) + 1'b1 : '0);

        if (b_take) write_busy[axi_b[port].id] <= 1'b0;
        if (aw_take) begin
          write_busy[axi_aw[port].id] <= 1'b1;
          aw_len[aw_count[OrderW-1:0]] <= axi_aw[port].len[1:0];
          aw_count <= aw_count + 1'b1;
        end

        if (w_take) begin
          w_beat <= axi_w[port].last ? '0 : w_beat + 1'b1;
          if (axi_w[port].last) begin
            w_len[w_count[OrderW-1:0]] <= w_beat[1:0];
            w_count <= w_count + 1'b1;
          end
        end
        if (match_now) matched <= matched + 1'b1;
      end
    end

    // valid and payload held until ready
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        aw_held |-> axi_aw_valid[port] && axi_aw[port] == aw_last)
    else $error("rvm_mss: port %0d aw dropped or changed before awready", port);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        w_held |-> axi_w_valid[port] && axi_w[port] == w_last)
    else $error("rvm_mss: port %0d w dropped or changed before wready", port);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        ar_held |-> axi_ar_valid[port] && axi_ar[port] == ar_last)
    else $error("rvm_mss: port %0d ar dropped or changed before arready", port);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_r_ready[port] && axi_b_ready[port])
    else $error("rvm_mss: port %0d rready or bready low outside reset", port);

    // bursts of one to four sectors inside one line
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_ar_valid[port] |-> axi_ar[port].len <= 8'd3 &&
        axi_ar[port].size == RVM_AXI_SIZE_32B && axi_ar[port].burst == RVM_AXI_INCR &&
        axi_ar[port].addr[4:0] == '0 && 3'(axi_ar[port].addr[6:5]) + 3'(axi_ar[port].len) <= 3'd3)
    else $error("rvm_mss: port %0d read burst outside the burst rules", port);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_aw_valid[port] |-> axi_aw[port].len <= 8'd3 &&
        axi_aw[port].size == RVM_AXI_SIZE_32B && axi_aw[port].burst == RVM_AXI_INCR &&
        axi_aw[port].addr[4:0] == '0 && 3'(axi_aw[port].addr[6:5]) + 3'(axi_aw[port].len) <= 3'd3)
    else $error("rvm_mss: port %0d write burst outside the burst rules", port);

    // ids in range and free, read sectors within the budget
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_ar_valid[port] |-> int'(axi_ar[port].id) < int'(CFG.rd_ids) &&
        !read_busy[axi_ar[port].id])
    else $error("rvm_mss: port %0d arid out of range or outstanding", port);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_aw_valid[port] |-> axi_aw[port].id[RVM_AXI_ID_W-1:WriteIdW] == '0 &&
        !write_busy[axi_aw[port].id])
    else $error("rvm_mss: port %0d awid out of range or outstanding", port);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_ar_valid[port] |-> int'(read_sectors) - int'(sectors_freed) + int'(axi_ar[port].len) + 1
        <= int'(CFG.rd_sectors))
    else $error("rvm_mss: port %0d read issued past the outstanding sector budget", port);

    // w bursts match the aw lengths in order, whichever channel leads
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        match_now |-> w_len[matched[OrderW-1:0]] == aw_len[matched[OrderW-1:0]])
    else $error("rvm_mss: port %0d w burst length or wlast disagrees with awlen", port);
    assert property (@(posedge clk) disable iff (!rst_n_sync) axi_w_valid[port] |-> w_beat <= 3'd3)
    else $error("rvm_mss: port %0d w burst longer than four beats", port);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        aw_count - matched <= (OrderW + 1)'(CFG.wr_ids) &&
        w_count - matched <= (OrderW + 1)'(CFG.wr_ids))
    else $error("rvm_mss: port %0d aw and w bursts apart by more than wr_ids", port);

    // r and b only for outstanding ids, rlast on the last beat, never exokay
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_r_valid[port] |-> read_busy[axi_r[port].id])
    else $error("rvm_mss: port %0d r beat for an id with no read outstanding", port);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_r_valid[port] && read_busy[axi_r[port].id] |->
        axi_r[port].last == (read_beat[axi_r[port].id] == read_len[axi_r[port].id]))
    else $error("rvm_mss: port %0d rlast not on the last beat of the burst", port);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_r_valid[port] |-> axi_r[port].resp != AxiExokay)
    else $error("rvm_mss: port %0d memory answered a read with exokay", port);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_b_valid[port] |-> write_busy[axi_b[port].id])
    else $error("rvm_mss: port %0d b for an id with no write outstanding", port);
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        axi_b_valid[port] |-> axi_b[port].resp != AxiExokay)
    else $error("rvm_mss: port %0d memory answered a write with exokay", port);
  end

  // outputs in reset and in the first cycle after
  //
  // The simulation starts every flop at a random value. When the synchronized reset starts low,
  // the assertion of rst_n makes no falling edge on it, and the flops behind it keep their start
  // values until the first clock edge takes the reset branch. The checks therefore start after
  // the first clock edge or the first falling edge of the synchronized reset.
  logic reset_seen;
  logic leaving_reset;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n_sync) reset_seen <= 1'b1;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      leaving_reset <= 1'b1;
    end else begin
      leaving_reset <= 1'b0;
    end
  end

  assert property (@(posedge clk) reset_seen && (!rst_n_sync || leaving_reset) |->
      sm_req_ready == '0 && sm_rsp_valid == '0)
  else $error("rvm_mss: sm_req_ready or sm_rsp_valid high in reset or in the first cycle after");
  assert property (@(posedge clk) reset_seen && (!rst_n_sync || leaving_reset) |->
      axi_aw_valid == '0 && axi_w_valid == '0 && axi_ar_valid == '0)
  else $error("rvm_mss: axi valid high in reset or in the first cycle after");
  assert property (@(posedge clk) reset_seen && (!rst_n_sync || leaving_reset) |-> !irq)
  else $error("rvm_mss: irq high in reset or in the first cycle after");
  assert property (@(posedge clk) reset_seen && !rst_n_sync |->
      axi_r_ready == '0 && axi_b_ready == '0 && !apb_pready && !apb_pslverr)
  else $error("rvm_mss: rready, bready, apb_pready or apb_pslverr high in reset");

  // apb requester
  //
  // The copies of the previous cycle have no reset. A transfer whose access phase falls in the
  // last cycle of the synchronized reset waits for apb_pready, and the hold rule must see that
  // wait state at the first edge after reset.
  logic                      apb_setup_last;
  logic                      apb_wait_last;
  logic                      apb_pwrite_last;
  logic [RVM_APB_ADDR_W-1:0] apb_paddr_last;
  logic [              31:0] apb_pwdata_last;
  logic [               3:0] apb_pstrb_last;

  always_ff @(posedge clk) begin
    apb_setup_last  <= apb_psel && !apb_penable;
    apb_wait_last   <= apb_psel && apb_penable && !apb_pready;
    apb_pwrite_last <= apb_pwrite;
    apb_paddr_last  <= apb_paddr;
    apb_pwdata_last <= apb_pwdata;
    apb_pstrb_last  <= apb_pstrb;
  end

  assert property (@(posedge clk) disable iff (!rst_n_sync)
      apb_penable |-> apb_psel && (apb_setup_last || apb_wait_last))
  else $error("rvm_mss: apb_penable without a setup phase");
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      apb_psel && apb_penable && (apb_setup_last || apb_wait_last) |->
      apb_paddr == apb_paddr_last && apb_pwrite == apb_pwrite_last &&
      (!apb_pwrite || apb_pwdata == apb_pwdata_last && apb_pstrb == apb_pstrb_last))
  else $error("rvm_mss: apb address, direction or write data changed in the access phase");
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      apb_wait_last |-> apb_psel && apb_penable)
  else $error("rvm_mss: apb_psel or apb_penable dropped before apb_pready");

  // apb completer without wait states
  assert property (@(posedge clk) disable iff (!rst_n_sync) apb_pready)
  else $error("rvm_mss: apb_pready low outside reset");
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      apb_psel && apb_penable && (apb_pwrite || apb_pslverr) |-> apb_prdata == '0)
  else $error("rvm_mss: apb_prdata not 0 on a write or an error");

  initial begin
    assert (CFG.num_slices == 2 * CFG.num_ports)
    else $fatal(1, "rvm_mss: two slices per memory port");
    assert (CFG.num_lanes == RVM_LANES)
    else $fatal(1, "rvm_mss: lane count differs from the request type");
  end
`endif

endmodule
