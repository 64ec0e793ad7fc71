module rvm_l2_rsp
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t    CFG        = RVM_CFG_DEFAULT,
    parameter type         rsp_flit_t = rvm_rsp_flit_t,
    parameter int unsigned JOBS       = 8
) (
    input logic clk,
    input logic rst_n,

    // jobs from the pipeline, one flit per sector of the mask, or one for a job without sectors
    input  logic                                  job_valid,
    input  rvm_rsp_kind_e                         job_kind,
    input  logic             [      RVM_SM_W-1:0] job_dst,
    input  logic             [ RVM_FLIT_ID_W-1:0] job_id,
    input  rvm_warp_t                             job_warp,
    input  rvm_sector_mask_t                      job_sectors,
    input  rvm_err_e         [   RVM_SECTORS-1:0] job_status,
    input  rvm_sector_data_t [   RVM_SECTORS-1:0] job_data,
    output logic             [$clog2(JOBS+1)-1:0] job_count,

    // fills of the miss handler
    input  logic                                 fill_valid,
    output logic                                 fill_ready,
    input  logic             [     RVM_SM_W-1:0] fill_dst,
    input  logic             [RVM_FLIT_ID_W-1:0] fill_id,
    input  logic             [              1:0] fill_sector,
    input  rvm_err_e                             fill_status,
    input  rvm_sector_data_t                     fill_data,

    // write-through acknowledgments
    input  logic                     ack_valid,
    output logic                     ack_ready,
    input  logic      [RVM_SM_W-1:0] ack_dst,
    input  rvm_warp_t                ack_warp,
    input  rvm_err_e                 ack_status,

    // atomic old values
    input  logic                                 amo_valid,
    output logic                                 amo_ready,
    input  logic             [     RVM_SM_W-1:0] amo_dst,
    input  logic             [RVM_FLIT_ID_W-1:0] amo_id,
    input  rvm_warp_t                            amo_warp,
    input  rvm_err_e                             amo_status,
    input  rvm_sector_data_t                     amo_data,

    // system invalidation acknowledgments, one per set bit
    input  logic [CFG.num_sms-1:0] sysinv_pending,
    output logic [CFG.num_sms-1:0] sysinv_sent,

    output logic      rsp_valid,
    output rsp_flit_t rsp,
    input  logic      rsp_credit
);

  localparam int unsigned PtrW = $clog2(JOBS);
  localparam int unsigned CountW = $clog2(JOBS + 1);
  localparam int unsigned CreditW = $clog2(CFG.xbar_buf_depth + 1);
  localparam int unsigned Sources = 5;

  typedef struct packed {
    rvm_rsp_kind_e              kind;
    logic [RVM_SM_W-1:0]        dst;
    logic [RVM_FLIT_ID_W-1:0]   id;
    rvm_warp_t                  warp;
    rvm_sector_mask_t           sectors;
    rvm_err_e [RVM_SECTORS-1:0] status;
  } job_t;

  // job queue, headers in flops and sector data in ram
  job_t             [       JOBS-1:0] job;
  logic             [       PtrW-1:0] head;
  logic             [       PtrW-1:0] tail;
  logic             [     CountW-1:0] fill;
  rvm_sector_mask_t                   left;
  logic                               job_pop;
  logic                               job_take;
  logic             [            1:0] job_sector;
  logic                               job_last;
  rvm_sector_data_t [RVM_SECTORS-1:0] job_ram_read;

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(JOBS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // the sectors still to send of the head job
  always_comb begin
    rvm_sector_mask_t remaining;
    remaining  = (left == '0) ? job[head].sectors : left;
    job_sector = '0;
    for (int s = RVM_SECTORS - 1; s >= 0; s--) begin
      if (remaining[s]) job_sector = 2'(s);
    end
    job_last = (remaining & ~(RVM_SECTORS'(1) << job_sector)) == '0;
  end

  assign job_pop = job_take && job_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      fill <= '0;
      left <= '0;
    end else begin
      if (job_valid) tail <= next_ptr(tail);
      if (job_pop) head <= next_ptr(head);
      fill <= fill + CountW'(job_valid) - CountW'(job_pop);
      if (job_take) begin
        left <= job_last ? '0
            : (((left == '0) ? job[head].sectors : left) & ~(RVM_SECTORS'(1) << job_sector));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_valid) begin
      job[tail].kind    <= job_kind;
      job[tail].dst     <= job_dst;
      job[tail].id      <= job_id;
      job[tail].warp    <= job_warp;
      job[tail].sectors <= job_sectors;
      job[tail].status  <= job_status;
    end
  end

  for (genvar s = 0; s < RVM_SECTORS; s++) begin : gen_data
    rvm_sram_1r1w #(
        .DEPTH(JOBS),
        .WIDTH(RVM_SECTOR_BITS)
    ) u_data (
        .clk         (clk),
        .read_enable (job_take && job_sector == 2'(s)),
        .read_addr   (head),
        .read_data   (job_ram_read[s]),
        .write_enable(job_valid),
        .write_addr  (tail),
        .write_data  (job_data[s])
    );
  end

  assign job_count = fill;

  // pick one source per cycle while a credit is held
  logic [        CreditW-1:0] credits;
  logic [        Sources-1:0] request;
  logic [        Sources-1:0] grant;
  logic [$clog2(Sources)-1:0] last_grant;
  logic                       sysinv_found;
  logic [       RVM_SM_W-1:0] sysinv_dst;
  logic [       RVM_SM_W-1:0] sysinv_start;

  // system invalidation acknowledgments, SMs round robin from the one after the last answered
  always_comb begin
    sysinv_found = 1'b0;
    sysinv_dst   = '0;
    for (int k = CFG.num_sms - 1; k >= 0; k--) begin
      int unsigned sm;
      sm = 32'(sysinv_start) + 32'(k);
      if (sm >= CFG.num_sms) sm = sm - CFG.num_sms;
      if (sysinv_pending[sm]) begin
        sysinv_found = 1'b1;
        sysinv_dst   = RVM_SM_W'(sm);
      end
    end
  end

  assign request = {amo_valid, sysinv_found, ack_valid, fill_valid, fill != '0}
                 & {Sources{credits != '0}};

  always_comb begin
    grant = '0;
    for (int k = Sources; k >= 1; k--) begin
      int unsigned source;
      source = 32'(last_grant) + 32'(k);
      if (source >= Sources) source = source - Sources;
      if (request[source]) grant = Sources'(1) << source;
    end
  end

  assign job_take   = grant[0];
  assign fill_ready = grant[1];
  assign ack_ready  = grant[2];
  assign amo_ready  = grant[4];
  always_comb begin
    for (int i = 0; i < CFG.num_sms; i++) sysinv_sent[i] = grant[3] && sysinv_dst == RVM_SM_W'(i);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits      <= CreditW'(CFG.xbar_buf_depth);
      last_grant   <= '0;
      sysinv_start <= '0;
    end else begin
      credits <= credits - CreditW'(grant != '0) + CreditW'(rsp_credit);
      for (int s = 0; s < Sources; s++) begin
        if (grant[s]) last_grant <= ($clog2(Sources))'(s);
      end
      if (grant[3]) begin
        sysinv_start <= sysinv_dst == RVM_SM_W'(CFG.num_sms - 1) ? '0 : sysinv_dst + 1'b1;
      end
    end
  end

  // output register, the job data comes from its ram the cycle after the read
  logic                   out_from_job;
  logic             [1:0] out_sector;
  rvm_sector_data_t       out_data;
  rsp_flit_t              out_flit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid    <= 1'b0;
      out_flit     <= '0;
      out_from_job <= 1'b0;
      out_sector   <= '0;
      out_data     <= '0;
    end else begin
      rsp_valid    <= grant != '0;
      out_from_job <= grant[0];
      if (grant[0]) begin
        out_flit.kind   <= job[head].kind;
        out_flit.dst    <= job[head].dst;
        out_flit.port   <= (job[head].kind == RVM_RSP_ACK) ? job[head].warp[0] : job[head].id[0];
        out_flit.id     <= job[head].id;
        out_flit.warp   <= job[head].warp;
        out_flit.sector <= job_sector;
        out_flit.status <= job[head].status[job_sector];
        out_sector      <= job_sector;
      end else if (grant[1]) begin
        out_flit.kind   <= RVM_RSP_FILL;
        out_flit.dst    <= fill_dst;
        out_flit.port   <= fill_id[0];
        out_flit.id     <= fill_id;
        out_flit.warp   <= '0;
        out_flit.sector <= fill_sector;
        out_flit.status <= fill_status;
        out_data        <= fill_data;
      end else if (grant[2]) begin
        out_flit.kind   <= RVM_RSP_ACK;
        out_flit.dst    <= ack_dst;
        out_flit.port   <= ack_warp[0];
        out_flit.id     <= '0;
        out_flit.warp   <= ack_warp;
        out_flit.sector <= '0;
        out_flit.status <= ack_status;
        out_data        <= '0;
      end else if (grant[3]) begin
        out_flit.kind   <= RVM_RSP_SYSINV;
        out_flit.dst    <= sysinv_dst;
        out_flit.port   <= 1'b0;
        out_flit.id     <= '0;
        out_flit.warp   <= '0;
        out_flit.sector <= '0;
        out_flit.status <= RVM_ERR_NONE;
        out_data        <= '0;
      end
      if (grant[4]) begin
        out_flit.kind   <= RVM_RSP_ATOMIC;
        out_flit.dst    <= amo_dst;
        out_flit.port   <= amo_id[0];
        out_flit.id     <= amo_id;
        out_flit.warp   <= amo_warp;
        out_flit.sector <= '0;
        out_flit.status <= amo_status;
        out_data        <= amo_data;
      end
    end
  end

  // the data field is muxed after the register
  always_comb begin
    rsp      = out_flit;
    rsp.data = out_from_job ? job_ram_read[out_sector] : out_data;
  end

`ifndef SYNTHESIS
  // job queue
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> fill < CountW'(JOBS))
  else $error("rvm_l2_rsp: job pushed into a full queue");
  assert property (@(posedge clk) disable iff (!rst_n) job_take |-> fill != '0)
  else $error("rvm_l2_rsp: job taken from an empty queue");
  assert property (@(posedge clk) disable iff (!rst_n)
      PtrW'(tail - head) == PtrW'(fill) && (fill == '0 || fill == CountW'(JOBS) || tail != head))
  else $error("rvm_l2_rsp: job queue pointers disagree with its fill level");
  assert property (@(posedge clk) disable iff (!rst_n)
      left != '0 |-> fill != '0 && (left & ~job[head].sectors) == '0)
  else $error("rvm_l2_rsp: sectors left of a job that is not at the head");
  assert property (@(posedge clk) disable iff (!rst_n) job_take && !job_last |=> left != '0)
  else $error("rvm_l2_rsp: job left the head with sectors to send");

  // one source per flit, and only with a credit
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("rvm_l2_rsp: two sources granted");
  assert property (@(posedge clk) disable iff (!rst_n) grant != '0 |-> credits != '0)
  else $error("rvm_l2_rsp: flit sent without a credit");
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_credit |-> credits < CreditW'(CFG.xbar_buf_depth))
  else $error("rvm_l2_rsp: credit returned with none outstanding");
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0)
  else $error("rvm_l2_rsp: grant without a request");

  // an SM owed an acknowledgment sees every other SM answered at most once ahead of it
  int unsigned sysinv_passed[CFG.num_sms];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sysinv_passed <= '{default: 0};
    end else begin
      for (int i = 0; i < CFG.num_sms; i++) begin
        if (!sysinv_pending[i] || sysinv_sent[i]) sysinv_passed[i] <= 0;
        else if (grant[3]) sysinv_passed[i] <= sysinv_passed[i] + 1;
      end
    end
  end

  for (genvar i = 0; i < CFG.num_sms; i++) begin : gen_sysinv_bound
    assert property (@(posedge clk) disable iff (!rst_n) sysinv_passed[i] < CFG.num_sms)
    else $error("rvm_l2_rsp: acknowledgment to SM %0d passed over by more than the other SMs", i);
  end
`endif

endmodule
