module rvm_xbar_block
  import rvm_pkg::*;
#(
    localparam rvm_cfg_t    CFG       = RVM_CFG_SMALL,
    localparam int unsigned NumSms    = CFG.num_sms,
    localparam int unsigned NumSlices = CFG.num_slices
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic          [   NumSms-1:0] req_in_valid,
    input  rvm_req_flit_t [   NumSms-1:0] req_in,
    output logic          [   NumSms-1:0] req_in_credit,
    output logic          [NumSlices-1:0] req_out_valid,
    output rvm_req_flit_t [NumSlices-1:0] req_out,
    input  logic          [NumSlices-1:0] req_out_credit,
    input  logic          [NumSlices-1:0] rsp_in_valid,
    input  rvm_rsp_flit_t [NumSlices-1:0] rsp_in,
    output logic          [NumSlices-1:0] rsp_in_credit,
    output logic          [ 2*NumSms-1:0] rsp_out_valid,
    output rvm_rsp_flit_t [ 2*NumSms-1:0] rsp_out,
    output logic                          stall
);

  rvm_req_flit_t req_in_array[NumSms];
  rvm_req_flit_t req_out_array[NumSlices];
  rvm_rsp_flit_t rsp_in_array[NumSlices];
  rvm_rsp_flit_t rsp_out_array[2*NumSms];

  for (genvar sm = 0; sm < NumSms; sm++) begin : g_sm
    assign req_in_array[sm] = req_in[sm];
  end

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_slice
    assign req_out[slice]      = req_out_array[slice];
    assign rsp_in_array[slice] = rsp_in[slice];
  end

  for (genvar port = 0; port < 2 * NumSms; port++) begin : g_port
    assign rsp_out[port] = rsp_out_array[port];
  end

  rvm_xbar #(
      .CFG(CFG)
  ) u_xbar (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_in_valid  (req_in_valid),
      .req_in        (req_in_array),
      .req_in_credit (req_in_credit),
      .req_out_valid (req_out_valid),
      .req_out       (req_out_array),
      .req_out_credit(req_out_credit),
      .rsp_in_valid  (rsp_in_valid),
      .rsp_in        (rsp_in_array),
      .rsp_in_credit (rsp_in_credit),
      .rsp_out_valid (rsp_out_valid),
      .rsp_out       (rsp_out_array),
      .stall         (stall)
  );

endmodule
