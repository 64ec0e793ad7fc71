module rvm_mss
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG       = RVM_CFG_DEFAULT,
    parameter type      sm_req_t  = rvm_sm_req_t,
    parameter type      sm_rsp_t  = rvm_sm_rsp_t
) (
    input  logic                           clk,
    input  logic                           rst_n,

    // sm ports
    input  logic        [CFG.num_sms-1:0]   sm_req_valid,
    output logic        [CFG.num_sms-1:0]   sm_req_ready,
    input  sm_req_t                         sm_req       [CFG.num_sms],
    output logic        [CFG.num_sms-1:0]   sm_rsp_valid,
    input  logic        [CFG.num_sms-1:0]   sm_rsp_ready,
    output sm_rsp_t                         sm_rsp       [CFG.num_sms],

    // axi4 memory ports
    output logic        [CFG.num_ports-1:0] axi_aw_valid,
    input  logic        [CFG.num_ports-1:0] axi_aw_ready,
    output rvm_axi_aw_t                     axi_aw       [CFG.num_ports],
    output logic        [CFG.num_ports-1:0] axi_w_valid,
    input  logic        [CFG.num_ports-1:0] axi_w_ready,
    output rvm_axi_w_t                      axi_w        [CFG.num_ports],
    input  logic        [CFG.num_ports-1:0] axi_b_valid,
    output logic        [CFG.num_ports-1:0] axi_b_ready,
    input  rvm_axi_b_t                      axi_b        [CFG.num_ports],
    output logic        [CFG.num_ports-1:0] axi_ar_valid,
    input  logic        [CFG.num_ports-1:0] axi_ar_ready,
    output rvm_axi_ar_t                     axi_ar       [CFG.num_ports],
    input  logic        [CFG.num_ports-1:0] axi_r_valid,
    output logic        [CFG.num_ports-1:0] axi_r_ready,
    input  rvm_axi_r_t                      axi_r        [CFG.num_ports],

    // apb4 control
    input  logic                           apb_psel,
    input  logic                           apb_penable,
    input  logic                           apb_pwrite,
    input  logic        [RVM_APB_ADDR_W-1:0] apb_paddr,
    input  logic        [31:0]             apb_pwdata,
    input  logic        [3:0]              apb_pstrb,
    input  logic        [2:0]              apb_pprot,
    output logic                           apb_pready,
    output logic        [31:0]             apb_prdata,
    output logic                           apb_pslverr,

    output logic                           irq
);

endmodule
