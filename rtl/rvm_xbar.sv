module rvm_xbar
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG        = RVM_CFG_DEFAULT,
    parameter type      req_flit_t = rvm_req_flit_t,
    parameter type      rsp_flit_t = rvm_rsp_flit_t
) (
    input logic clk,
    input logic rst_n,

    // request network, l1 sources hold credits for their input buffers
    input  logic      [   CFG.num_sms-1:0] req_in_valid,
    input  req_flit_t                      req_in        [   CFG.num_sms],
    output logic      [   CFG.num_sms-1:0] req_in_credit,
    output logic      [CFG.num_slices-1:0] req_out_valid,
    output req_flit_t                      req_out       [CFG.num_slices],
    input  logic      [CFG.num_slices-1:0] req_out_credit,

    // response network, outputs {sm, port} without ready
    input  logic      [CFG.num_slices-1:0] rsp_in_valid,
    input  rsp_flit_t                      rsp_in       [CFG.num_slices],
    output logic      [CFG.num_slices-1:0] rsp_in_credit,
    output logic      [ 2*CFG.num_sms-1:0] rsp_out_valid,
    output rsp_flit_t                      rsp_out      [ 2*CFG.num_sms],

    // request network input holding a flit that sends none
    output logic stall
);

  localparam int unsigned NumSms = CFG.num_sms;
  localparam int unsigned NumSlices = CFG.num_slices;
  localparam int unsigned ReqOutW = (NumSlices > 1) ? $clog2(NumSlices) : 1;
  localparam int unsigned RspOutW = $clog2(2 * NumSms);
  localparam int unsigned SmW = RspOutW - 1;

  logic [NumSms-1:0][ReqOutW-1:0]    req_dest;
  logic [NumSlices-1:0][RspOutW-1:0] rsp_dest;
  logic                              unused_rsp_stall;

  // routing
  for (genvar sm = 0; sm < NumSms; sm++) begin : g_req_dest
    assign req_dest[sm] = req_in[sm].dst[ReqOutW-1:0];
  end

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_rsp_dest
    assign rsp_dest[slice] = {rsp_in[slice].dst[SmW-1:0], rsp_in[slice].port};
  end

  rvm_xbar_net #(
      .CFG        (CFG),
      .flit_t     (req_flit_t),
      .NUM_IN     (NumSms),
      .NUM_OUT    (NumSlices),
      .OUT_CREDITS(CFG.l2_in_depth)
  ) u_req_net (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (req_in_valid),
      .in_flit   (req_in),
      .in_dest   (req_dest),
      .in_credit (req_in_credit),
      .out_valid (req_out_valid),
      .out_flit  (req_out),
      .out_credit(req_out_credit),
      .stall     (stall)
  );

  rvm_xbar_net #(
      .CFG        (CFG),
      .flit_t     (rsp_flit_t),
      .NUM_IN     (NumSlices),
      .NUM_OUT    (2 * NumSms),
      .OUT_CREDITS(0)
  ) u_rsp_net (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (rsp_in_valid),
      .in_flit   (rsp_in),
      .in_dest   (rsp_dest),
      .in_credit (rsp_in_credit),
      .out_valid (rsp_out_valid),
      .out_flit  (rsp_out),
      .out_credit('0),
      .stall     (unused_rsp_stall)
  );

`ifndef SYNTHESIS
  for (genvar sm = 0; sm < NumSms; sm++) begin : g_req_check
    assert property (@(posedge clk) disable iff (!rst_n)
        req_in_valid[sm] |-> int'(req_in[sm].dst) < int'(NumSlices))
    else $error("rvm_xbar: request to a slice that does not exist");
  end

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_rsp_check
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_in_valid[slice] |-> int'(rsp_in[slice].dst) < int'(NumSms))
    else $error("rvm_xbar: response to an sm that does not exist");
  end
`endif

endmodule
