module rvm_sram_1p_array #(
    parameter  int unsigned DEPTH       = 1024,
    parameter  int unsigned WIDTH       = 34,
    parameter  int unsigned MACRO       = 1,
    parameter  int unsigned MACRO_DEPTH = 256,
    parameter  int unsigned MACRO_WIDTH = 34,
    localparam int unsigned AddrW       = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             enable,
    input  logic             write,
    input  logic [AddrW-1:0] addr,
    input  logic [WIDTH-1:0] write_data,
    output logic [WIDTH-1:0] read_data
);

  localparam int unsigned MacroAddrW = $clog2(MACRO_DEPTH);
  localparam int unsigned Rows = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned Columns = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PaddedW = Columns * MACRO_WIDTH;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

  logic [   PaddedW-1:0]              padded_write;
  logic [MacroAddrW-1:0]              macro_addr;
  logic [      RowW-1:0]              row;
  logic [      RowW-1:0]              read_row;
  logic [      Rows-1:0][PaddedW-1:0] row_data;

  assign padded_write = PaddedW'(write_data);

  // row from the high address bits
  if (Rows > 1) begin : g_rows
    assign macro_addr = addr[MacroAddrW-1:0];
    assign row        = addr[AddrW-1:MacroAddrW];
  end else begin : g_one_row
    assign macro_addr = MacroAddrW'(addr);
    assign row        = '0;
  end

  // the row of the last read, so the output holds like a single macro
  always_ff @(posedge clk) begin
    if (enable && !write) read_row <= row;
  end

  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic row_enable;

    assign row_enable = enable && row == RowW'(r);

    for (genvar c = 0; c < Columns; c++) begin : g_column
      if (MACRO == 0) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk   (clk),
            .ce_in (row_enable),
            .we_in (write),
            .addr_in(macro_addr),
            .wd_in (padded_write[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO == 1) begin : g_256x34
        fakeram7_256x34 u_macro (
            .clk   (clk),
            .ce_in (row_enable),
            .we_in (write),
            .addr_in(macro_addr),
            .wd_in (padded_write[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk   (clk),
            .ce_in (row_enable),
            .we_in (write),
            .addr_in(macro_addr),
            .wd_in (padded_write[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  assign read_data = WIDTH'(row_data[read_row]);

endmodule
