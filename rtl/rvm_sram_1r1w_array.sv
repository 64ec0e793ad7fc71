module rvm_sram_1r1w_array #(
    parameter  int unsigned DEPTH       = 256,
    parameter  int unsigned WIDTH       = 104,
    parameter  int unsigned MACRO       = 0,
    parameter  int unsigned MACRO_DEPTH = 128,
    parameter  int unsigned MACRO_WIDTH = 64,
    localparam int unsigned AddrW       = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             read_enable,
    input  logic [AddrW-1:0] read_addr,
    output logic [WIDTH-1:0] read_data,
    input  logic             write_enable,
    input  logic [AddrW-1:0] write_addr,
    input  logic [WIDTH-1:0] write_data
);

  localparam int unsigned MacroAddrW = $clog2(MACRO_DEPTH);
  localparam int unsigned Rows = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned Columns = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PaddedW = Columns * MACRO_WIDTH;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

  logic [   PaddedW-1:0]              padded_write;
  logic [MacroAddrW-1:0]              macro_read_addr;
  logic [MacroAddrW-1:0]              macro_write_addr;
  logic [      RowW-1:0]              read_row;
  logic [      RowW-1:0]              write_row;
  logic [      RowW-1:0]              last_read_row;
  logic [      Rows-1:0][PaddedW-1:0] row_data;

  assign padded_write = PaddedW'(write_data);

  // row from the high address bits
  if (Rows > 1) begin : g_rows
    assign macro_read_addr  = read_addr[MacroAddrW-1:0];
    assign macro_write_addr = write_addr[MacroAddrW-1:0];
    assign read_row         = read_addr[AddrW-1:MacroAddrW];
    assign write_row        = write_addr[AddrW-1:MacroAddrW];
  end else begin : g_one_row
    assign macro_read_addr  = MacroAddrW'(read_addr);
    assign macro_write_addr = MacroAddrW'(write_addr);
    assign read_row         = '0;
    assign write_row        = '0;
  end

  always_ff @(posedge clk) begin
    if (read_enable) last_read_row <= read_row;
  end

  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic row_read;
    logic row_write;

    assign row_read  = read_enable && read_row == RowW'(r);
    assign row_write = write_enable && write_row == RowW'(r);

    for (genvar c = 0; c < Columns; c++) begin : g_column
      if (MACRO == 0) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (row_read),
            .wen_in   (row_write),
            .raddr_in (macro_read_addr),
            .waddr_in (macro_write_addr),
            .wdata_in (padded_write[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ('1),
            .rdata_out(row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO == 1) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (row_read),
            .wen_in   (row_write),
            .raddr_in (macro_read_addr),
            .waddr_in (macro_write_addr),
            .wdata_in (padded_write[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ('1),
            .rdata_out(row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (row_read),
            .wen_in   (row_write),
            .raddr_in (macro_read_addr),
            .waddr_in (macro_write_addr),
            .wdata_in (padded_write[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ('1),
            .rdata_out(row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  assign read_data = WIDTH'(row_data[last_read_row]);

endmodule
