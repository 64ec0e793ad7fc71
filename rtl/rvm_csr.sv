module rvm_csr
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT
) (
    input  logic                          clk,
    input  logic                          rst_n,

    // apb4 slave
    input  logic                          psel,
    input  logic                          penable,
    input  logic                          pwrite,
    input  logic [RVM_APB_ADDR_W-1:0]     paddr,
    input  logic [31:0]                   pwdata,
    input  logic [3:0]                    pstrb,
    input  logic [2:0]                    pprot,
    output logic                          pready,
    output logic [31:0]                   prdata,
    output logic                          pslverr,

    // shadow modes, applied by each l1 at its drain
    output logic [CFG.num_sms-1:0]        mode_request,
    input  logic [CFG.num_sms-1:0]        mode_applied,
    output logic [CFG.num_sms-1:0][2:0]   carve_ways_shadow,
    output rvm_addr_t                     aperture_base_shadow,
    output rvm_addr_t                     aperture_limit_shadow,
    output logic                          hash_select,

    // error records from the funnel
    input  logic                          err_valid,
    output logic                          err_ready,
    input  rvm_err_rec_t                  err,

    output logic                          irq
);

endmodule
