module rvm_l2_mshr_written
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t CFG = RVM_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // command from the update stage
    input logic                                cmd_valid,
    input logic                                cmd_alloc,
    input logic           [ RVM_L2_MSHR_W-1:0] cmd_index,
    input logic                                cmd_write_valid,
    input logic           [               1:0] cmd_write_sector,
    input rvm_sector_be_t                      cmd_write_mask,
    input logic                                cmd_forward,
    input logic           [RVM_LINE_BYTES-1:0] cmd_forward_mask,

    // written bytes of the staged entry
    input  logic                      stage_load,
    input  logic [ RVM_L2_MSHR_W-1:0] stage_index,
    output logic [RVM_LINE_BYTES-1:0] stage_written
);

  localparam int unsigned Mshrs = CFG.l2_mshrs;
  localparam int unsigned IndexW = RVM_L2_MSHR_W;

  logic           [         Mshrs-1:0][RVM_LINE_BYTES-1:0] written;

  // written bytes of the last command
  logic                                                    written_valid;
  logic                                                    written_alloc;
  logic           [        IndexW-1:0]                     written_index;
  logic                                                    written_forward;
  logic           [RVM_LINE_BYTES-1:0]                     written_forward_mask;
  logic                                                    written_write;
  logic           [               1:0]                     written_sector;
  rvm_sector_be_t                                          written_mask;

  // The written bytes of a command are applied one cycle late, because the command is decided
  // late in the update stage and the byte masks of every entry are wide. The stager reads them
  // no earlier than the fourth cycle after the last command to its entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) written_valid <= 1'b0;
    else written_valid <= cmd_valid && (cmd_alloc || cmd_write_valid);
  end

  always_ff @(posedge clk) begin
    if (cmd_valid) begin
      written_alloc        <= cmd_alloc;
      written_index        <= cmd_index;
      written_forward      <= cmd_forward;
      written_forward_mask <= cmd_forward_mask;
      written_write        <= cmd_write_valid;
      written_sector       <= cmd_write_sector;
      written_mask         <= cmd_write_mask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else begin
      if (written_valid && written_alloc) begin
        written[written_index] <= written_forward ? written_forward_mask : '0;
      end
      if (written_valid && written_write) begin
        written[written_index][RVM_SECTOR_BYTES*written_sector+:RVM_SECTOR_BYTES] <=
            (written_alloc && !written_forward ? '0
              : (written_alloc
                 ? written_forward_mask[RVM_SECTOR_BYTES*written_sector+:RVM_SECTOR_BYTES]
                 : written[written_index][RVM_SECTOR_BYTES*written_sector+:RVM_SECTOR_BYTES]))
            | written_mask;
      end
    end
  end

  assign stage_written = written[stage_index];

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_load |-> !(written_valid && written_index == stage_index))
  else
    $error("rvm_l2_mshr_written: staged line read while a command to its written bytes is pending");
`endif

endmodule
