module rvm_xbar_tb;
  import rvm_pkg::*;

  localparam longint unsigned TimeoutCycles = 400000;

  logic        clk;
  logic        default_done;
  logic        small_done;
  int unsigned default_passed;
  int unsigned default_failed;
  int unsigned small_passed;
  int unsigned small_failed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rvm_xbar_bench #(
      .CFG (RVM_CFG_DEFAULT),
      .NAME("16x16"),
      .SEED(32'h5eed_0016)
  ) u_default (
      .clk   (clk),
      .done  (default_done),
      .passed(default_passed),
      .failed(default_failed)
  );

  rvm_xbar_bench #(
      .CFG (RVM_CFG_SMALL),
      .NAME("2x2"),
      .SEED(32'h5eed_0002)
  ) u_small (
      .clk   (clk),
      .done  (small_done),
      .passed(small_passed),
      .failed(small_failed)
  );

  initial begin
    @(posedge clk);
    fork
      wait (default_done === 1'b1 && small_done === 1'b1);
      #(TimeoutCycles * 10);
    join_any
    if (default_done !== 1'b1 || small_done !== 1'b1) begin
      $display("xbar: %0d passed, %0d failed", default_passed + small_passed,
               default_failed + small_failed + 1);
      $fatal(1, "xbar: testbench watchdog expired after %0d cycles", TimeoutCycles);
    end
    $display("xbar: %0d passed, %0d failed", default_passed + small_passed,
             default_failed + small_failed);
    if (default_failed + small_failed != 0) $fatal(1, "xbar: failures");
    $finish;
  end

endmodule
