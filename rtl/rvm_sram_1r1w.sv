module rvm_sram_1r1w #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     read_enable,
    input  logic [$clog2(DEPTH)-1:0] read_addr,
    output logic [        WIDTH-1:0] read_data,
    input  logic                     write_enable,
    input  logic [$clog2(DEPTH)-1:0] write_addr,
    input  logic [        WIDTH-1:0] write_data
);

  localparam bit Tiled = rvm_sram_pkg::UseMacros && DEPTH * WIDTH > rvm_sram_pkg::FlopBits;
  localparam rvm_sram_pkg::macro_table_t Macros = rvm_sram_pkg::RegisterFileMacros;

  // behavioural model: a read and a write to one address in the same cycle return the old data
  // the array stays at module scope, where testbenches flip its bits, and is unused when tiled
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WIDTH-1:0] memory[DEPTH];
  /* verilator lint_on UNUSEDSIGNAL */

  if (Tiled) begin : g_macros
    localparam rvm_sram_pkg::plan_t Plan = rvm_sram_pkg::choose(Macros, DEPTH, WIDTH);
    localparam int unsigned MainW = Plan.main_width;

    rvm_sram_1r1w_array #(
        .DEPTH      (DEPTH),
        .WIDTH      (MainW),
        .MACRO      (Plan.main),
        .MACRO_DEPTH(Macros[Plan.main].depth),
        .MACRO_WIDTH(Macros[Plan.main].width)
    ) u_main (
        .clk         (clk),
        .read_enable (read_enable),
        .read_addr   (read_addr),
        .read_data   (read_data[MainW-1:0]),
        .write_enable(write_enable),
        .write_addr  (write_addr),
        .write_data  (write_data[MainW-1:0])
    );

    if (MainW < WIDTH) begin : g_rest
      rvm_sram_1r1w_array #(
          .DEPTH      (DEPTH),
          .WIDTH      (WIDTH - MainW),
          .MACRO      (Plan.rest),
          .MACRO_DEPTH(Macros[Plan.rest].depth),
          .MACRO_WIDTH(Macros[Plan.rest].width)
      ) u_rest (
          .clk         (clk),
          .read_enable (read_enable),
          .read_addr   (read_addr),
          .read_data   (read_data[WIDTH-1:MainW]),
          .write_enable(write_enable),
          .write_addr  (write_addr),
          .write_data  (write_data[WIDTH-1:MainW])
      );
    end
  end else begin : g_model
    logic [WIDTH-1:0] stored;
    logic [WIDTH-1:0] flips;

    always_ff @(posedge clk) begin
      if (read_enable) stored <= memory[read_addr];
      if (write_enable) memory[write_addr] <= write_data;
    end

    rvm_sram_fault #(
        .WIDTH(WIDTH)
    ) u_fault (
        .clk (clk),
        .read(read_enable),
        .mask(flips)
    );

    assign read_data = stored ^ flips;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) read_enable |-> !$isunknown(read_addr))
  else $error("rvm_sram_1r1w: unknown read address");
  assert property (@(posedge clk) write_enable |-> !$isunknown(write_addr))
  else $error("rvm_sram_1r1w: unknown write address");
`endif

endmodule
