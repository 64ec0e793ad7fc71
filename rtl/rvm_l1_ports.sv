module rvm_l1_ports
  import rvm_pkg::*;
#(
    parameter  rvm_cfg_t    CFG        = RVM_CFG_DEFAULT,
    parameter  type         rsp_flit_t = rvm_rsp_flit_t,
    localparam int unsigned IndexW     = $clog2(CFG.l1_mshrs),
    localparam int unsigned SlotW      = $clog2(CFG.l1_amo_slots)
) (
    input logic clk,
    input logic rst_n,

    // sm port, closed until the slices are initialized
    input  logic l2_ready,
    input  logic sm_req_valid,
    output logic sm_req_ready,
    output logic coalescer_req_valid,
    input  logic coalescer_req_ready,
    input  logic hold,
    input  logic maint_hold,
    output logic port_hold,

    // response network, two ports without ready
    input  logic             [       1:0] net_rsp_valid,
    input  rsp_flit_t                     net_rsp       [2],
    output logic             [       1:0] fill_valid,
    output logic             [IndexW-1:0] fill_index    [2],
    output logic             [       1:0] fill_sector   [2],
    output logic             [       1:0] fill_error,
    output rvm_sector_data_t              fill_data     [2],
    output logic             [       1:0] amo_rsp_valid,
    output logic             [ SlotW-1:0] amo_rsp_slot  [2],
    output rvm_err_e                      amo_rsp_status[2],
    output logic             [     127:0] amo_rsp_data  [2],
    input  rvm_warp_t                     amo_rsp_warp  [2],
    output logic             [       1:0] ack_valid,
    output rvm_warp_t                     ack_warp      [2],
    output logic             [       1:0] ack_error,
    output logic             [       1:0] sysinv_ack,

    // drain and idle
    input  logic coalescer_idle,
    input  logic pipe_idle,
    input  logic mshr_idle,
    input  logic sender_idle,
    input  logic rsp_idle,
    input  logic writes_idle,
    output logic l1_idle,
    output logic drained,
    output logic idle,

    // error records of the coalescer and the pipeline
    input  logic         coalescer_err_valid,
    output logic         coalescer_err_ready,
    input  rvm_err_rec_t coalescer_err,
    input  logic         pipe_err_valid,
    output logic         pipe_err_ready,
    input  rvm_err_rec_t pipe_err,
    output logic         err_valid,
    input  logic         err_ready,
    output rvm_err_rec_t err
);

  localparam int unsigned ErrDepth = 4;

  logic                                  err_push_valid;
  logic                                  err_push_ready;
  rvm_err_rec_t                          err_push;
  logic                                  err_turn;
  logic                                  take_pipe_err;
  logic         [$clog2(ErrDepth+1)-1:0] err_count;

  // sm port
  assign coalescer_req_valid = sm_req_valid && l2_ready;
  assign sm_req_ready = coalescer_req_ready && l2_ready;
  assign port_hold = hold || maint_hold;

  // response ports, each sinks one flit every cycle
  for (genvar port = 0; port < 2; port++) begin : g_port
    rvm_rsp_kind_e kind;
    assign kind = net_rsp[port].kind;

    assign fill_valid[port] = net_rsp_valid[port] && kind == RVM_RSP_FILL;
    assign fill_index[port] = net_rsp[port].id[IndexW-1:0];
    assign fill_sector[port] = net_rsp[port].sector;
    assign fill_error[port] = net_rsp[port].status != RVM_ERR_NONE;
    assign fill_data[port] = net_rsp[port].data;

    assign amo_rsp_valid[port] = net_rsp_valid[port] && kind == RVM_RSP_ATOMIC;
    assign amo_rsp_slot[port] = net_rsp[port].id[SlotW-1:0];
    // a failed write-through of a system-shared atomic leaves its old values good, so the lanes
    // answer without an error and the warp's next release reports it
    assign amo_rsp_status[port] = net_rsp[port].status == RVM_ERR_WRITE ? RVM_ERR_NONE
        : net_rsp[port].status;
    assign amo_rsp_data[port] = net_rsp[port].data[127:0];

    // an atomic response also retires the write the coalescer counted for it
    assign ack_valid[port] = net_rsp_valid[port] && (kind == RVM_RSP_ACK || kind == RVM_RSP_ATOMIC);
    assign ack_warp[port] = kind == RVM_RSP_ACK ? net_rsp[port].warp : amo_rsp_warp[port];
    assign ack_error[port] = (kind == RVM_RSP_ACK && net_rsp[port].status != RVM_ERR_NONE)
        || (kind == RVM_RSP_ATOMIC && net_rsp[port].status == RVM_ERR_WRITE);

    assign sysinv_ack[port] = net_rsp_valid[port] && kind == RVM_RSP_SYSINV;
  end

  assign l1_idle = coalescer_idle && pipe_idle && mshr_idle && sender_idle && rsp_idle;

  // drained stays up for the rest of the hold, because nothing new is sent once the hold has
  // emptied the L1. Fills of loads still outstanding pass through the pipeline meanwhile.
  logic drain_point;
  logic drained_seen;

  assign drain_point = coalescer_idle && pipe_idle && sender_idle && writes_idle;
  assign drained = maint_hold && (drained_seen || drain_point);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drained_seen <= 1'b0;
    else drained_seen <= drained;
  end

  assign idle = l1_idle && err_count == '0;

  // error records, coalescer and pipeline in turn
  assign take_pipe_err = pipe_err_valid && (err_turn || !coalescer_err_valid);
  assign err_push_valid = coalescer_err_valid || pipe_err_valid;
  assign err_push = take_pipe_err ? pipe_err : coalescer_err;
  assign pipe_err_ready = err_push_ready && take_pipe_err;
  assign coalescer_err_ready = err_push_ready && !take_pipe_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_turn <= 1'b0;
    end else if (err_push_valid && err_push_ready) begin
      err_turn <= !take_pipe_err;
    end
  end

  rvm_fifo #(
      .T    (rvm_err_rec_t),
      .DEPTH(ErrDepth)
  ) u_err (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(err_push_valid),
      .push_ready(err_push_ready),
      .push_data (err_push),
      .pop_valid (err_valid),
      .pop_ready (err_ready),
      .pop_data  (err),
      .count     (err_count)
  );

`ifndef SYNTHESIS
  for (genvar port = 0; port < 2; port++) begin : g_rsp_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     net_rsp_valid[port] && net_rsp[port].kind != RVM_RSP_ACK
                     && net_rsp[port].kind != RVM_RSP_SYSINV |-> net_rsp[port].id[0] == 1'(port))
    else $error("rvm_l1_ports: response on the wrong port");
  end
  assert property (@(posedge clk) disable iff (!rst_n) err_valid && !err_ready |=> err_valid)
  else $error("rvm_l1_ports: error record withdrawn");
  assert property (@(posedge clk) disable iff (!rst_n) drained |-> sender_idle && coalescer_idle)
  else $error("rvm_l1_ports: request accepted or sent while drained");
`endif

endmodule
