module rvm_l2_data
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // access of one line's sectors, the same way and row in every bank
    input logic                                       access_valid,
    input logic                                       access_write,
    input logic             [$clog2(CFG.l2_sets)-1:0] access_set,
    input logic             [$clog2(CFG.l2_ways)-1:0] access_way,
    input rvm_sector_mask_t                           access_sectors,
    input rvm_sector_data_t [        RVM_SECTORS-1:0] write_data,

    // the cycle after a read
    output rvm_sector_data_t [RVM_SECTORS-1:0]      read_data,
    output logic             [RVM_SECTORS-1:0]      single_error,
    output logic             [RVM_SECTORS-1:0]      double_error,
    output logic             [RVM_SECTORS-1:0][7:0] syndrome
);

  localparam int unsigned SetW = $clog2(CFG.l2_sets);
  localparam int unsigned WayW = $clog2(CFG.l2_ways);
  localparam int unsigned BankWays = 8;
  localparam int unsigned BankWayW = 3;
  localparam int unsigned RowW = SetW + WayW - BankWayW;
  localparam int unsigned Rows = 1 << RowW;
  localparam int unsigned CheckW = RVM_SECTOR_BITS / 8;
  localparam int unsigned CodeW = RVM_SECTOR_BITS + CheckW;

  logic [       RowW-1:0]                             row;
  logic [RVM_SECTORS-1:0][     CheckW-1:0]            write_check;
  logic [   BankWays-1:0][RVM_SECTORS-1:0][CodeW-1:0] bank_read;
  logic [   BankWayW-1:0]                             read_way;

  // row {set, way[3]}
  if (RowW > SetW) begin : gen_row_high
    assign row = {access_set, access_way[WayW-1:BankWayW]};
  end else begin : gen_row_set
    assign row = access_set;
  end

  // bank {way[2:0], sector}
  for (genvar w = 0; w < BankWays; w++) begin : gen_way
    for (genvar s = 0; s < RVM_SECTORS; s++) begin : gen_sector
      logic            enable;
      logic            bank_write;
      logic [RowW-1:0] bank_row;

      assign enable = access_valid && access_sectors[s] && access_way[BankWayW-1:0] == BankWayW'(w);

      // Each bank takes its row and write flag through gates of its own, cleared while the bank
      // is not enabled. One shared driver of the 64 macro pins is not buffered in synthesis,
      // because the pins lie in other modules.
      assign bank_row = enable ? row : '0;
      assign bank_write = enable && access_write;

      rvm_sram_1p #(
          .DEPTH(Rows),
          .WIDTH(CodeW)
      ) u_bank (
          .clk       (clk),
          .enable    (enable),
          .write     (bank_write),
          .addr      (bank_row),
          .write_data({write_check[s], write_data[s]}),
          .read_data (bank_read[w][s])
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_way <= '0;
    end else if (access_valid && !access_write) begin
      read_way <= access_way[BankWayW-1:0];
    end
  end

  // encode the write data, check and correct the read data
  for (genvar s = 0; s < RVM_SECTORS; s++) begin : gen_ecc
    rvm_l2_ecc u_ecc (
        .encode_data (write_data[s]),
        .encode_check(write_check[s]),
        .decode_data (bank_read[read_way][s][RVM_SECTOR_BITS-1:0]),
        .decode_check(bank_read[read_way][s][RVM_SECTOR_BITS+:CheckW]),
        .corrected   (read_data[s]),
        .single_error(single_error[s]),
        .double_error(double_error[s]),
        .syndrome    (syndrome[s])
    );
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(access_valid))
  else $error("rvm_l2_data: unknown access request");
  assert property (@(posedge clk) disable iff (!rst_n) access_valid |-> !$isunknown(
      {access_write, access_set, access_way, access_sectors}
  ) && access_sectors != '0)
  else $error("rvm_l2_data: access with an unknown address or without a sector");

  // a read is checked the next cycle against the way it addressed
  assert property (@(posedge clk) disable iff (!rst_n)
      access_valid && !access_write |=> read_way == $past(
      access_way[BankWayW-1:0]
  ))
  else $error("rvm_l2_data: read data selected from another way");
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      access_valid && !access_write
  ) |-> (single_error & double_error) == '0)
  else $error("rvm_l2_data: sector both corrected and uncorrectable");
`endif

endmodule
