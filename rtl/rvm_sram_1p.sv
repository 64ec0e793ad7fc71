module rvm_sram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] write_data,
    output logic [        WIDTH-1:0] read_data
);

  localparam bit Tiled = rvm_sram_pkg::UseMacros && DEPTH * WIDTH > rvm_sram_pkg::FlopBits;
  localparam rvm_sram_pkg::macro_table_t Macros = rvm_sram_pkg::OnePortMacros;

  // behavioural model of a one-port array without write mask: one access per cycle, read data
  // valid the cycle after the access and held until the next read
  // the array stays at module scope, where testbenches flip its bits, and is unused when tiled
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WIDTH-1:0] memory[DEPTH];
  /* verilator lint_on UNUSEDSIGNAL */

  if (Tiled) begin : g_macros
    localparam rvm_sram_pkg::plan_t Plan = rvm_sram_pkg::choose(Macros, DEPTH, WIDTH);
    localparam int unsigned MainW = Plan.main_width;

    rvm_sram_1p_array #(
        .DEPTH      (DEPTH),
        .WIDTH      (MainW),
        .MACRO      (Plan.main),
        .MACRO_DEPTH(Macros[Plan.main].depth),
        .MACRO_WIDTH(Macros[Plan.main].width)
    ) u_main (
        .clk       (clk),
        .enable    (enable),
        .write     (write),
        .addr      (addr),
        .write_data(write_data[MainW-1:0]),
        .read_data (read_data[MainW-1:0])
    );

    if (MainW < WIDTH) begin : g_rest
      rvm_sram_1p_array #(
          .DEPTH      (DEPTH),
          .WIDTH      (WIDTH - MainW),
          .MACRO      (Plan.rest),
          .MACRO_DEPTH(Macros[Plan.rest].depth),
          .MACRO_WIDTH(Macros[Plan.rest].width)
      ) u_rest (
          .clk       (clk),
          .enable    (enable),
          .write     (write),
          .addr      (addr),
          .write_data(write_data[WIDTH-1:MainW]),
          .read_data (read_data[WIDTH-1:MainW])
      );
    end
  end else begin : g_model
    logic [WIDTH-1:0] stored;
    logic [WIDTH-1:0] flips;

    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) begin
          memory[addr] <= write_data;
        end else begin
          stored <= memory[addr];
        end
      end
    end

    rvm_sram_fault #(
        .WIDTH(WIDTH)
    ) u_fault (
        .clk (clk),
        .read(enable && !write),
        .mask(flips)
    );

    assign read_data = stored ^ flips;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) enable |-> !$isunknown(addr))
  else $error("rvm_sram_1p: unknown address");
  assert property (@(posedge clk) enable |-> !$isunknown(write))
  else $error("rvm_sram_1p: unknown write enable");
`endif

endmodule
