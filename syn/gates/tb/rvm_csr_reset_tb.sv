`timescale 1ns / 10ps

module rvm_csr_reset_tb;

  // widths of the two-SM configuration, which Icarus cannot take from the package
  localparam int unsigned Sms = 2;
  localparam int unsigned AddrW = 40;
  localparam int unsigned LineW = 33;
  localparam int unsigned ScrubIntervalW = 16;
  localparam int unsigned Checks = 13;

  logic                      clk;
  logic                      rst_n;
  logic                      checking;
  logic [        Checks-1:0] unknown;
  logic                      pready;
  logic                      pslverr;
  logic                      irq;
  logic [           Sms-1:0] mode_request;
  logic                      maint_start;
  logic                      hash_request;
  logic                      err_ready;
  logic [         3*Sms-1:0] carve_ways_shadow;
  logic [         AddrW-1:0] aperture_base_shadow;
  logic [         AddrW-1:0] aperture_limit_shadow;
  logic [         LineW-1:0] maint_range_base;
  logic [         LineW-1:0] maint_range_limit;
  logic [ScrubIntervalW-1:0] scrub_interval;

  rvm_gates_reset_seq #(
      .BLOCK("rvm_csr")
  ) u_seq (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .ready   (),
      .failed  (|unknown)
  );

  // No transfer, event or record, and their fields unknown. maint_op is the write data of the
  // start and is not checked.
  rvm_csr_block u_block (
      .clk                  (clk),
      .rst_n                (rst_n),
      .psel                 (1'b0),
      .penable              (1'b0),
      .pwrite               (1'bx),
      .paddr                ('x),
      .pwdata               ('x),
      .pstrb                ('x),
      .pprot                ('x),
      .pready               (pready),
      .prdata               (),
      .pslverr              (pslverr),
      .mode_request         (mode_request),
      .mode_applied         ('0),
      .carve_ways_shadow    (carve_ways_shadow),
      .aperture_base_shadow (aperture_base_shadow),
      .aperture_limit_shadow(aperture_limit_shadow),
      .maint_start          (maint_start),
      .maint_op             (),
      .maint_range_base     (maint_range_base),
      .maint_range_limit    (maint_range_limit),
      .maint_done           (1'b0),
      .maint_errors         ('0),
      .hash_request         (hash_request),
      .hash_active          (1'b0),
      .scrub_interval       (scrub_interval),
      .l1_events            ('0),
      .l2_events            ('0),
      .axi_read_beat        ('0),
      .axi_write_beat       ('0),
      .xbar_stall           (1'b0),
      .err_valid            (1'b0),
      .err_ready            (err_ready),
      .err                  ('x),
      .err_lost             ('0),
      .irq                  (irq)
  );

  // handshakes, requests and the interrupt
  rvm_gates_known #(
      .NAME("pready")
  ) u_pready (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (pready),
      .unknown (unknown[0])
  );

  rvm_gates_known #(
      .NAME("pslverr")
  ) u_pslverr (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (pslverr),
      .unknown (unknown[1])
  );

  rvm_gates_known #(
      .NAME("irq")
  ) u_irq (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (irq),
      .unknown (unknown[2])
  );

  rvm_gates_known #(
      .NAME ("mode_request"),
      .WIDTH(Sms)
  ) u_mode_request (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (mode_request),
      .unknown (unknown[3])
  );

  rvm_gates_known #(
      .NAME("maint_start")
  ) u_maint_start (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (maint_start),
      .unknown (unknown[4])
  );

  rvm_gates_known #(
      .NAME("hash_request")
  ) u_hash_request (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (hash_request),
      .unknown (unknown[5])
  );

  rvm_gates_known #(
      .NAME("err_ready")
  ) u_err_ready (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (err_ready),
      .unknown (unknown[6])
  );

  // register values that steer the other units
  rvm_gates_known #(
      .NAME ("carve_ways_shadow"),
      .WIDTH(3 * Sms)
  ) u_carve_ways_shadow (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (carve_ways_shadow),
      .unknown (unknown[7])
  );

  rvm_gates_known #(
      .NAME ("aperture_base_shadow"),
      .WIDTH(AddrW)
  ) u_aperture_base_shadow (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (aperture_base_shadow),
      .unknown (unknown[8])
  );

  rvm_gates_known #(
      .NAME ("aperture_limit_shadow"),
      .WIDTH(AddrW)
  ) u_aperture_limit_shadow (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (aperture_limit_shadow),
      .unknown (unknown[9])
  );

  rvm_gates_known #(
      .NAME ("maint_range_base"),
      .WIDTH(LineW)
  ) u_maint_range_base (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (maint_range_base),
      .unknown (unknown[10])
  );

  rvm_gates_known #(
      .NAME ("maint_range_limit"),
      .WIDTH(LineW)
  ) u_maint_range_limit (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (maint_range_limit),
      .unknown (unknown[11])
  );

  rvm_gates_known #(
      .NAME ("scrub_interval"),
      .WIDTH(ScrubIntervalW)
  ) u_scrub_interval (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (scrub_interval),
      .unknown (unknown[12])
  );

endmodule
