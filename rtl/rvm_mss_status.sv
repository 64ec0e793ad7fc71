module rvm_mss_status
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // slices through their tag initialization
    input  logic [CFG.num_slices-1:0] slice_init_done,
    output logic                      l2_ready,

    // beats at the axi handshakes, for the counters
    input  logic [CFG.num_ports-1:0] axi_r_valid,
    input  logic [CFG.num_ports-1:0] axi_r_ready,
    input  logic [CFG.num_ports-1:0] axi_w_valid,
    input  logic [CFG.num_ports-1:0] axi_w_ready,
    output logic [CFG.num_ports-1:0] axi_read_beat,
    output logic [CFG.num_ports-1:0] axi_write_beat
);

  assign l2_ready = &slice_init_done;
  assign axi_read_beat = axi_r_valid & axi_r_ready;
  assign axi_write_beat = axi_w_valid & axi_w_ready;

`ifndef SYNTHESIS
  // every slice initializes its tags once after reset
  assert property (@(posedge clk) disable iff (!rst_n) l2_ready |=> l2_ready)
  else $error("rvm_mss_status: a slice left the initialized state");
`endif

endmodule
