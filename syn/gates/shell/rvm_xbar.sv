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

  localparam int unsigned ReqW = $bits(req_flit_t);
  localparam int unsigned RspW = $bits(rsp_flit_t);
  localparam int unsigned DefaultReqW = $bits(rvm_req_flit_t);
  localparam int unsigned DefaultRspW = $bits(rvm_rsp_flit_t);

  logic [   CFG.num_sms*ReqW-1:0] req_in_bits;
  logic [CFG.num_slices*ReqW-1:0] req_out_bits;
  logic [CFG.num_slices*RspW-1:0] rsp_in_bits;
  logic [ 2*CFG.num_sms*RspW-1:0] rsp_out_bits;

  if (CFG != RVM_CFG_SMALL || ReqW != DefaultReqW || RspW != DefaultRspW) begin : g_size_check
    $error("rvm_xbar: the netlist is mapped for the two-SM configuration");
  end

  for (genvar sm = 0; sm < CFG.num_sms; sm++) begin : g_sm
    assign req_in_bits[sm*ReqW+:ReqW] = req_in[sm];
  end

  for (genvar slice = 0; slice < CFG.num_slices; slice++) begin : g_slice
    assign req_out[slice] = req_out_bits[slice*ReqW+:ReqW];
    assign rsp_in_bits[slice*RspW+:RspW] = rsp_in[slice];
  end

  for (genvar port = 0; port < 2 * CFG.num_sms; port++) begin : g_port
    assign rsp_out[port] = rsp_out_bits[port*RspW+:RspW];
  end

  rvm_xbar_block u_block (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_in_valid  (req_in_valid),
      .req_in        (req_in_bits),
      .req_in_credit (req_in_credit),
      .req_out_valid (req_out_valid),
      .req_out       (req_out_bits),
      .req_out_credit(req_out_credit),
      .rsp_in_valid  (rsp_in_valid),
      .rsp_in        (rsp_in_bits),
      .rsp_in_credit (rsp_in_credit),
      .rsp_out_valid (rsp_out_valid),
      .rsp_out       (rsp_out_bits),
      .stall         (stall)
  );

endmodule
