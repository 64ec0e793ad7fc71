package rvm_sram_pkg;

  // macros in synthesis, or in simulation with +define+RVM_SRAM_MACROS
`ifdef SYNTHESIS
  localparam bit UseMacros = 1'b1;
`elsif RVM_SRAM_MACROS
  localparam bit UseMacros = 1'b1;
`else
  localparam bit UseMacros = 1'b0;
`endif

  // arrays up to this size stay in flops
  localparam int unsigned FlopBits = 4096;

  localparam int unsigned MacroTypes = 3;

  // footprint in 10 nm units with the 2 um placement halo on every side
  typedef struct packed {
    int unsigned     depth;
    int unsigned     width;
    longint unsigned footprint;
  } macro_t;

  typedef macro_t [MacroTypes-1:0] macro_table_t;

  // one-port macros without write mask
  localparam macro_table_t OnePortMacros = '{
      0: '{depth: 256, width: 256, footprint: longint'(3325 + 400) * (8400 + 400)},
      1: '{depth: 256, width: 34, footprint: longint'(893 + 400) * (4200 + 400)},
      2: '{depth: 256, width: 32, footprint: longint'(836 + 400) * (4200 + 400)}
  };

  // register file macros, one read and one write port
  localparam macro_table_t RegisterFileMacros = '{
      0: '{depth: 128, width: 64, footprint: longint'(836 + 400) * (3360 + 400)},
      1: '{depth: 64, width: 64, footprint: longint'(836 + 400) * (2800 + 400)},
      2: '{depth: 32, width: 46, footprint: longint'(608 + 400) * (1680 + 400)}
  };

  // rest is MacroTypes when one macro type covers the whole width
  typedef struct packed {
    logic [31:0] main;
    logic [31:0] rest;
    logic [31:0] main_width;
  } plan_t;

  // total footprint, with the macro count as the tie-break
  function automatic longint unsigned tile_cost(input macro_t macro, input int unsigned depth,
                                                input int unsigned width);
    int unsigned     rows;
    int unsigned     columns;
    longint unsigned count;
    rows    = (depth + macro.depth - 1) / macro.depth;
    columns = (width + macro.width - 1) / macro.width;
    count   = longint'(rows) * longint'(columns);
    return count * macro.footprint * 1024 + count;
  endfunction

  // one macro type, or one for the whole multiples of its width and another for the rest
  function automatic plan_t choose(input macro_table_t macros, input int unsigned depth,
                                   input int unsigned width);
    plan_t           best;
    longint unsigned best_cost;
    longint unsigned cost;
    int unsigned     main_width;
    best      = '{main: 0, rest: MacroTypes, main_width: width};
    best_cost = tile_cost(macros[0], depth, width);
    for (int unsigned main = 0; main < MacroTypes; main++) begin
      cost = tile_cost(macros[main], depth, width);
      if (cost < best_cost) begin
        best      = '{main: main, rest: MacroTypes, main_width: width};
        best_cost = cost;
      end
      main_width = width / macros[main].width * macros[main].width;
      if (main_width > 0 && main_width < width) begin
        for (int unsigned rest = 0; rest < MacroTypes; rest++) begin
          cost = tile_cost(macros[main], depth, main_width) +
              tile_cost(macros[rest], depth, width - main_width);
          if (cost < best_cost) begin
            best      = '{main: main, rest: rest, main_width: main_width};
            best_cost = cost;
          end
        end
      end
    end
    return best;
  endfunction

endpackage
