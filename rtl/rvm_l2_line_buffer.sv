module rvm_l2_line_buffer
  import rvm_pkg::*;
#(
    parameter  int unsigned ENTRIES = 16,
    localparam int unsigned IndexW  = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // one-sector merge, read the next cycle and written the cycle after
    input  logic                          merge_valid,
    input  logic             [IndexW-1:0] merge_index,
    input  logic             [       1:0] merge_sector,
    input  rvm_sector_be_t                merge_mask,
    input  rvm_sector_data_t              merge_data,
    output logic                          merge_reading,

    // whole line, or the sectors named, written ahead of a merge
    input logic                               line_valid,
    input logic             [     IndexW-1:0] line_index,
    input logic             [RVM_SECTORS-1:0] line_sectors,
    input rvm_sector_data_t [RVM_SECTORS-1:0] line_data,

    // whole line read, ignored while a merge reads
    input  logic                               read_valid,
    input  logic             [     IndexW-1:0] read_index,
    output rvm_sector_data_t [RVM_SECTORS-1:0] read_data
);

  logic             [     IndexW-1:0] merge_read_index;
  logic             [            1:0] merge_read_sector;
  rvm_sector_be_t                     merge_read_mask;
  rvm_sector_data_t                   merge_read_data;
  logic                               merge_write_valid;
  logic             [     IndexW-1:0] merge_write_index;
  logic             [            1:0] merge_write_sector;
  rvm_sector_be_t                     merge_write_mask;
  rvm_sector_data_t                   merge_write_new;
  rvm_sector_data_t                   merge_write_data;
  rvm_sector_data_t                   merge_old;
  logic             [RVM_SECTORS-1:0] bank_read;
  logic             [     IndexW-1:0] bank_read_index;
  logic             [     IndexW-1:0] read_pending_index;
  rvm_sector_data_t [RVM_SECTORS-1:0] bank_read_data;
  logic             [RVM_SECTORS-1:0] bank_write;
  logic             [     IndexW-1:0] bank_write_index;
  rvm_sector_data_t [RVM_SECTORS-1:0] bank_write_data;
  logic             [RVM_SECTORS-1:0] last_valid;
  logic             [     IndexW-1:0] last_index;
  rvm_sector_data_t [RVM_SECTORS-1:0] last_data;

  // merge pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_reading      <= 1'b0;
      merge_write_valid  <= 1'b0;
      last_valid         <= '0;
      read_pending_index <= '0;
    end else begin
      merge_reading     <= merge_valid;
      merge_write_valid <= merge_reading;
      last_valid        <= bank_write;
      if (bank_read != '0) read_pending_index <= bank_read_index;
    end
  end

  // a merge is taken in every cycle without an enable, because its valid comes late from the
  // update stage. The fields are used only with merge_reading
  always_ff @(posedge clk) begin
    merge_read_index  <= merge_index;
    merge_read_sector <= merge_sector;
    merge_read_mask   <= merge_mask;
    merge_read_data   <= merge_data;
    if (merge_reading) begin
      merge_write_index  <= merge_read_index;
      merge_write_sector <= merge_read_sector;
      merge_write_mask   <= merge_read_mask;
      merge_write_new    <= merge_read_data;
    end
    if (bank_write != '0) begin
      last_index <= bank_write_index;
      last_data  <= bank_write_data;
    end
  end

  // the rams return old data for a read in the cycle of a write, so that write is applied here
  always_comb begin
    for (int s = 0; s < RVM_SECTORS; s++) begin
      read_data[s] = (last_valid[s] && last_index == read_pending_index) ? last_data[s]
                                                                         : bank_read_data[s];
    end
    merge_old = read_data[merge_write_sector];
    for (int b = 0; b < RVM_SECTOR_BYTES; b++) begin
      merge_write_data[8*b+:8] = merge_write_mask[b] ? merge_write_new[8*b+:8] : merge_old[8*b+:8];
    end
  end

  // ports of the sector rams
  always_comb begin
    bank_read       = '0;
    bank_read_index = read_index;
    if (merge_reading) begin
      bank_read[merge_read_sector] = 1'b1;
      bank_read_index              = merge_read_index;
    end else if (read_valid) begin
      bank_read = '1;
    end

    bank_write       = '0;
    bank_write_index = line_index;
    bank_write_data  = line_data;
    if (line_valid) begin
      bank_write = line_sectors;
    end else if (merge_write_valid) begin
      bank_write[merge_write_sector]      = 1'b1;
      bank_write_index                    = merge_write_index;
      bank_write_data[merge_write_sector] = merge_write_data;
    end
  end

  for (genvar s = 0; s < RVM_SECTORS; s++) begin : g_sector
    rvm_sram_1r1w #(
        .DEPTH(ENTRIES),
        .WIDTH(RVM_SECTOR_BITS)
    ) u_ram (
        .clk         (clk),
        .read_enable (bank_read[s]),
        .read_addr   (bank_read_index),
        .read_data   (bank_read_data[s]),
        .write_enable(bank_write[s]),
        .write_addr  (bank_write_index),
        .write_data  (bank_write_data[s])
    );
  end

`ifndef SYNTHESIS
  // a merge write is never dropped for a line write
  assert property (@(posedge clk) disable iff (!rst_n) !(line_valid && merge_write_valid))
  else $error("rvm_l2_line_buffer: line write in the cycle of a merge write");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {merge_valid, line_valid, read_valid}
  ))
  else $error("rvm_l2_line_buffer: unknown request");
`endif

endmodule
