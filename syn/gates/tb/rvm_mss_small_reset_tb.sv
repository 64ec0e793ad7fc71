`timescale 1ns / 10ps

module rvm_mss_small_reset_tb;

  localparam int unsigned Sms = 2;
  localparam int unsigned Ports = 1;
  localparam int unsigned Checks = 10;

  logic              clk;
  logic              rst_n;
  logic              checking;
  logic              ready;
  logic [Checks-1:0] failed;
  logic [   Sms-1:0] sm_req_ready;
  logic [   Sms-1:0] sm_rsp_valid;
  logic [ Ports-1:0] axi_aw_valid;
  logic [ Ports-1:0] axi_w_valid;
  logic [ Ports-1:0] axi_b_ready;
  logic [ Ports-1:0] axi_ar_valid;
  logic [ Ports-1:0] axi_r_ready;
  logic              apb_pready;
  logic              apb_pslverr;
  logic              irq;

  rvm_gates_reset_seq #(
      .BLOCK("rvm_mss_small")
  ) u_seq (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .ready   (ready),
      .failed  (|failed)
  );

  // SMs, memory and host idle, every payload unknown
  rvm_mss_small u_block (
      .clk         (clk),
      .rst_n       (rst_n),
      .sm_req_valid('0),
      .sm_req_ready(sm_req_ready),
      .sm_req      ('x),
      .sm_rsp_valid(sm_rsp_valid),
      .sm_rsp_ready({Sms{ready}}),
      .sm_rsp      (),
      .axi_aw_valid(axi_aw_valid),
      .axi_aw_ready({Ports{ready}}),
      .axi_aw      (),
      .axi_w_valid (axi_w_valid),
      .axi_w_ready ({Ports{ready}}),
      .axi_w       (),
      .axi_b_valid ('0),
      .axi_b_ready (axi_b_ready),
      .axi_b       ('x),
      .axi_ar_valid(axi_ar_valid),
      .axi_ar_ready({Ports{ready}}),
      .axi_ar      (),
      .axi_r_valid ('0),
      .axi_r_ready (axi_r_ready),
      .axi_r       ('x),
      .apb_psel    (1'b0),
      .apb_penable (1'b0),
      .apb_pwrite  (1'bx),
      .apb_paddr   ('x),
      .apb_pwdata  ('x),
      .apb_pstrb   ('x),
      .apb_pprot   ('x),
      .apb_pready  (apb_pready),
      .apb_prdata  (),
      .apb_pslverr (apb_pslverr),
      .irq         (irq)
  );

  // every valid and ready output, the interrupt and pslverr are also low during reset
  rvm_gates_known #(
      .NAME        ("sm_req_ready"),
      .WIDTH       (Sms),
      .LOW_IN_RESET(1'b1)
  ) u_sm_req_ready (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (sm_req_ready),
      .failed  (failed[0])
  );

  rvm_gates_known #(
      .NAME        ("sm_rsp_valid"),
      .WIDTH       (Sms),
      .LOW_IN_RESET(1'b1)
  ) u_sm_rsp_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (sm_rsp_valid),
      .failed  (failed[1])
  );

  rvm_gates_known #(
      .NAME        ("axi_aw_valid"),
      .WIDTH       (Ports),
      .LOW_IN_RESET(1'b1)
  ) u_axi_aw_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (axi_aw_valid),
      .failed  (failed[2])
  );

  rvm_gates_known #(
      .NAME        ("axi_w_valid"),
      .WIDTH       (Ports),
      .LOW_IN_RESET(1'b1)
  ) u_axi_w_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (axi_w_valid),
      .failed  (failed[3])
  );

  rvm_gates_known #(
      .NAME        ("axi_b_ready"),
      .WIDTH       (Ports),
      .LOW_IN_RESET(1'b1)
  ) u_axi_b_ready (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (axi_b_ready),
      .failed  (failed[4])
  );

  rvm_gates_known #(
      .NAME        ("axi_ar_valid"),
      .WIDTH       (Ports),
      .LOW_IN_RESET(1'b1)
  ) u_axi_ar_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (axi_ar_valid),
      .failed  (failed[5])
  );

  rvm_gates_known #(
      .NAME        ("axi_r_ready"),
      .WIDTH       (Ports),
      .LOW_IN_RESET(1'b1)
  ) u_axi_r_ready (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (axi_r_ready),
      .failed  (failed[6])
  );

  rvm_gates_known #(
      .NAME        ("apb_pready"),
      .LOW_IN_RESET(1'b1)
  ) u_apb_pready (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (apb_pready),
      .failed  (failed[7])
  );

  rvm_gates_known #(
      .NAME        ("apb_pslverr"),
      .LOW_IN_RESET(1'b1)
  ) u_apb_pslverr (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (apb_pslverr),
      .failed  (failed[8])
  );

  rvm_gates_known #(
      .NAME        ("irq"),
      .LOW_IN_RESET(1'b1)
  ) u_irq (
      .clk     (clk),
      .rst_n   (rst_n),
      .checking(checking),
      .value   (irq),
      .failed  (failed[9])
  );

endmodule
