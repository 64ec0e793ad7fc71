module rvm_l1_banks
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT,
    localparam int unsigned Banks = CFG.l1_banks,
    localparam int unsigned RowW = $clog2(CFG.l1_ways * CFG.l1_sets)
) (
    input  logic                       clk,
    input  logic [Banks-1:0]           enable,
    input  logic [Banks-1:0]           write,
    input  logic [Banks-1:0][RowW-1:0] row,
    input  logic [Banks-1:0][    31:0] write_data,
    input  logic [Banks-1:0][     1:0] write_poison,
    output logic [Banks-1:0][    31:0] read_data,
    output logic [Banks-1:0][     1:0] read_error
);

  localparam int unsigned WordW = 34;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic [WordW-1:0] stored;
    logic [WordW-1:0] fetched;
    logic [      1:0] parity;

    // even parity per half-word, inverted to poison a merged half that kept bad bytes
    assign parity[0] = ^write_data[bank][15:0] ^ write_poison[bank][0];
    assign parity[1] = ^write_data[bank][31:16] ^ write_poison[bank][1];
    assign stored = {parity, write_data[bank]};

    rvm_sram_1p #(
        .DEPTH(CFG.l1_ways * CFG.l1_sets),
        .WIDTH(WordW)
    ) u_ram (
        .clk       (clk),
        .enable    (enable[bank]),
        .write     (write[bank]),
        .addr      (row[bank]),
        .write_data(stored),
        .read_data (fetched)
    );

    assign read_data[bank] = fetched[31:0];
    assign read_error[bank][0] = ^{fetched[32], fetched[15:0]};
    assign read_error[bank][1] = ^{fetched[33], fetched[31:16]};
  end

endmodule
