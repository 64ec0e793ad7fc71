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

  // macros in synthesis, or in simulation with +define+RVM_SRAM_MACROS
`ifdef SYNTHESIS
  localparam bit UseMacros = 1'b1;
`elsif RVM_SRAM_MACROS
  localparam bit UseMacros = 1'b1;
`else
  localparam bit UseMacros = 1'b0;
`endif

  localparam int unsigned FlopBits = 4096;
  localparam bit Tiled = UseMacros && DEPTH * WIDTH > FlopBits;

  // one-port macros
  localparam int unsigned Macros = 3;
  localparam int unsigned MacroDepth[Macros] = '{256, 256, 256};
  localparam int unsigned MacroWidth[Macros] = '{256, 34, 32};

  // footprint in 10 nm units with the 2 um placement halo on every side
  localparam longint unsigned MacroFootprint[Macros] = '{
      longint'(3325 + 400) * (8400 + 400),
      longint'(893 + 400) * (4200 + 400),
      longint'(836 + 400) * (4200 + 400)
  };

  typedef struct packed {
    logic [31:0] main;
    logic [31:0] rest;
    logic [31:0] main_width;
  } plan_t;

  // total footprint, with the macro count as the tie-break
  function automatic longint unsigned tile_cost(input logic [1:0] macro, input int unsigned width);
    int unsigned     rows;
    int unsigned     columns;
    longint unsigned count;
    rows    = (DEPTH + MacroDepth[macro] - 1) / MacroDepth[macro];
    columns = (width + MacroWidth[macro] - 1) / MacroWidth[macro];
    count   = longint'(rows) * longint'(columns);
    return count * MacroFootprint[macro] * 1024 + count;
  endfunction

  // one macro type, or one for the whole multiples of its width and another for the rest
  function automatic plan_t choose();
    plan_t           best;
    longint unsigned best_cost;
    longint unsigned cost;
    int unsigned     main_width;
    best      = '{main: 0, rest: Macros, main_width: WIDTH};
    best_cost = tile_cost(2'(0), WIDTH);
    for (int unsigned main = 0; main < Macros; main++) begin
      cost = tile_cost(2'(main), WIDTH);
      if (cost < best_cost) begin
        best      = '{main: main, rest: Macros, main_width: WIDTH};
        best_cost = cost;
      end
      main_width = WIDTH / MacroWidth[main] * MacroWidth[main];
      if (main_width > 0 && main_width < WIDTH) begin
        for (int unsigned rest = 0; rest < Macros; rest++) begin
          cost = tile_cost(2'(main), main_width) + tile_cost(2'(rest), WIDTH - main_width);
          if (cost < best_cost) begin
            best      = '{main: main, rest: rest, main_width: main_width};
            best_cost = cost;
          end
        end
      end
    end
    return best;
  endfunction

  // behavioural model of a one-port array without write mask: one access per cycle, read data
  // valid the cycle after the access and held until the next read
  // the array stays at module scope, where testbenches flip its bits, and is unused when tiled
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WIDTH-1:0] memory[DEPTH];
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // fault injection for verification: +rvm_flip_width=W picks the arrays of that width, and
  // +rvm_flip_single_ppm / +rvm_flip_double_ppm give the chance per read of one inverted bit or
  // of two inverted bits in one code word of +rvm_flip_word bits (64 unless given)
  int unsigned flip_width = 0;
  int unsigned single_ppm = 0;
  int unsigned double_ppm = 0;
  int unsigned word_bits = 64;

  initial begin
    void'($value$plusargs("rvm_flip_width=%d", flip_width));
    void'($value$plusargs("rvm_flip_single_ppm=%d", single_ppm));
    void'($value$plusargs("rvm_flip_double_ppm=%d", double_ppm));
    void'($value$plusargs("rvm_flip_word=%d", word_bits));
  end
`endif

  function automatic logic [WIDTH-1:0] fault();
    logic [WIDTH-1:0] mask;
    mask = '0;
`ifndef SYNTHESIS
    if (flip_width == WIDTH) begin
      int unsigned draw;
      int unsigned word;
      int unsigned first;
      draw = $urandom_range(999_999);
      if (draw < double_ppm && word_bits >= 2 && WIDTH >= word_bits) begin
        word = $urandom_range(WIDTH / word_bits - 1);
        first = $urandom_range(word_bits - 1);
        mask[word*word_bits+first] = 1'b1;
        mask[word*word_bits+(first+1+$urandom_range(word_bits-2))%word_bits] = 1'b1;
      end else if (draw < double_ppm + single_ppm) begin
        mask[$urandom_range(WIDTH-1)] = 1'b1;
      end
    end
`endif
    return mask;
  endfunction

  if (Tiled) begin : g_macros
    localparam plan_t Plan = choose();
    localparam int unsigned MainW = Plan.main_width;

    rvm_sram_1p_array #(
        .DEPTH      (DEPTH),
        .WIDTH      (MainW),
        .MACRO      (Plan.main),
        .MACRO_DEPTH(MacroDepth[Plan.main]),
        .MACRO_WIDTH(MacroWidth[Plan.main])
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
          .MACRO_DEPTH(MacroDepth[Plan.rest]),
          .MACRO_WIDTH(MacroWidth[Plan.rest])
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
    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) begin
          memory[addr] <= write_data;
        end else begin
          read_data <= memory[addr] ^ fault();
        end
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) enable |-> !$isunknown(addr))
  else $error("rvm_sram_1p: unknown address");
  assert property (@(posedge clk) enable |-> !$isunknown(write))
  else $error("rvm_sram_1p: unknown write enable");
`endif

endmodule
