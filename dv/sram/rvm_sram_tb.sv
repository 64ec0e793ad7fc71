module rvm_sram_tb;

  localparam int unsigned Cycles = 40_000;

  logic clk;
  logic run;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // every array size the design uses
  rvm_sram_1p_check #(.DEPTH(1024), .WIDTH(34)) u_l1_bank (.clk(clk), .run(run));
  rvm_sram_1p_check #(.DEPTH(256), .WIDTH(288)) u_l2_data (.clk(clk), .run(run));
  rvm_sram_1r1w_check #(.DEPTH(256), .WIDTH(104)) u_l1_tags (.clk(clk), .run(run));
  rvm_sram_1r1w_check #(.DEPTH(256), .WIDTH(42)) u_l1_waiters (.clk(clk), .run(run));
  rvm_sram_1r1w_check #(.DEPTH(16), .WIDTH(256)) u_sector_buffer (.clk(clk), .run(run));
  rvm_sram_1r1w_check #(.DEPTH(64), .WIDTH(243)) u_l1_prt (.clk(clk), .run(run));
  rvm_sram_1r1w_check #(.DEPTH(16), .WIDTH(367)) u_request_flit (.clk(clk), .run(run));
  rvm_sram_1r1w_check #(.DEPTH(16), .WIDTH(281)) u_response_flit (.clk(clk), .run(run));
  rvm_sram_1r1w_check #(.DEPTH(128), .WIDTH(736)) u_l2_tag (.clk(clk), .run(run));
  rvm_sram_1r1w_check #(.DEPTH(32), .WIDTH(256)) u_l2_mshr_line (.clk(clk), .run(run));
  rvm_sram_1r1w_check #(.DEPTH(512), .WIDTH(14)) u_l2_waiters (.clk(clk), .run(run));
  rvm_sram_1r1w_check #(.DEPTH(8), .WIDTH(256)) u_l2_rsp_data (.clk(clk), .run(run));

  initial begin
    int unsigned checks;
    int unsigned errors;
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    run = 1'b1;
    repeat (Cycles) @(posedge clk);
    run = 1'b0;
    repeat (4) @(posedge clk);

    checks = u_l1_bank.checks + u_l2_data.checks + u_l1_tags.checks + u_l1_waiters.checks +
        u_sector_buffer.checks + u_l1_prt.checks + u_request_flit.checks + u_response_flit.checks +
        u_l2_tag.checks + u_l2_mshr_line.checks + u_l2_waiters.checks + u_l2_rsp_data.checks;
    errors = u_l1_bank.errors + u_l2_data.errors + u_l1_tags.errors + u_l1_waiters.errors +
        u_sector_buffer.errors + u_l1_prt.errors + u_request_flit.errors + u_response_flit.errors +
        u_l2_tag.errors + u_l2_mshr_line.errors + u_l2_waiters.errors + u_l2_rsp_data.errors;
    $display("sram: %0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

endmodule
