module rvm_l1_banks
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT,
    localparam int unsigned Banks = CFG.l1_banks,
    localparam int unsigned RowW = $clog2(CFG.l1_ways * CFG.l1_sets)
) (
    input  logic                       clk,
    input  logic                       rst_n,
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

`ifndef SYNTHESIS
  // Parity faults injected into the bank reads (+rvm_flip_width=34) turn off the read-back check.
  // Testbenches that flip stored bits do so while the pipeline is idle, never between two
  // accesses in adjacent cycles.
  int unsigned flip_width = 0;
  initial void'($value$plusargs("rvm_flip_width=%d", flip_width));

  for (genvar bank = 0; bank < Banks; bank++) begin : g_check
    logic            reading;
    logic            last_write;
    logic [RowW-1:0] last_row;
    logic [    31:0] last_data;
    logic [     1:0] last_poison;
    logic            read_back;
    logic [    31:0] read_back_data;
    logic [     1:0] read_back_poison;
    logic            idle;
    logic [    31:0] idle_data;
    logic [     1:0] idle_error;

    assign reading = enable[bank] && !write[bank];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_write       <= 1'b0;
        last_row         <= '0;
        last_data        <= '0;
        last_poison      <= '0;
        read_back        <= 1'b0;
        read_back_data   <= '0;
        read_back_poison <= '0;
        idle             <= 1'b0;
        idle_data        <= '0;
        idle_error       <= '0;
      end else begin
        last_write       <= enable[bank] && write[bank];
        last_row         <= row[bank];
        last_data        <= write_data[bank];
        last_poison      <= write_poison[bank];
        read_back        <= reading && last_write && row[bank] == last_row && flip_width != 34;
        read_back_data   <= last_data;
        read_back_poison <= last_poison;
        idle             <= !reading;
        idle_data        <= read_data[bank];
        idle_error       <= read_error[bank];
      end
    end

    // a bank keeps its read word and error until its next read
    assert property (@(posedge clk) disable iff (!rst_n)
                     idle |-> read_data[bank] == idle_data && read_error[bank] == idle_error)
    else $error("rvm_l1_banks: read data of bank %0d changed without a read", bank);

    // a read right after a write of its row returns the word and flags exactly the poisoned halves
    assert property (@(posedge clk) disable iff (!rst_n)
                     read_back |-> read_data[bank] == read_back_data
                                   && read_error[bank] == read_back_poison)
    else
      $error(
          "rvm_l1_banks: bank %0d read %h with error %b, the write before gave %h with poison %b",
          bank,
          read_data[bank],
          read_error[bank],
          read_back_data,
          read_back_poison
      );
  end
`endif

endmodule
