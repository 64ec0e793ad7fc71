module tb_l1_bank_flip;

  int done = 0;

  initial begin
    if (tb_l1_core.Rows != 256)
      $fatal(1, "tb_l1_bank_flip: %0d rows per bank, not one macro of 256", tb_l1_core.Rows);
  end

  // The long escaped names of the netlist's instances are shortened in the Verilator model, so
  // each bank's macro is named in full here instead of being found from inside it.
  task automatic flip(int bank, int first, int stride, int bit_index, bit pair);
    case (bank)
      0: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[0].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      1: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[1].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      2: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[2].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      3: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[3].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      4: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[4].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      5: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[5].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      6: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[6].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      7: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[7].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      8: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[8].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      9: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[9].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      10: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[10].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      11: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[11].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      12: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[12].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      13: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[13].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      14: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[14].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      15: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[15].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      16: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[16].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      17: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[17].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      18: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[18].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      19: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[19].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      20: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[20].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      21: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[21].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      22: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[22].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      23: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[23].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      24: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[24].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      25: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[25].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      26: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[26].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      27: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[27].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      28: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[28].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      29: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[29].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      30: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[30].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      31: begin
        for (int row = first; row < 256; row += stride) begin
          tb_l1_core.u_pipe.u_access.u_block.\u_unit.u_banks.g_bank[31].u_ram.g_macros.u_main.g_row[0].g_column[0].g_256x34.u_macro .memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
        end
      end
      default: $fatal(1, "tb_l1_bank_flip: no bank %0d", bank);
    endcase
  endtask

  always @(tb_l1_core.bank_flip) begin
    for (; done < tb_l1_core.flip_bank.size(); done++) begin
      for (int bank = 0; bank < 32; bank++) begin
        if (tb_l1_core.flip_bank[done] < 0 || tb_l1_core.flip_bank[done] == bank) begin
          flip(bank, tb_l1_core.flip_first[done], tb_l1_core.flip_stride[done],
               tb_l1_core.flip_bit[done], tb_l1_core.flip_pair[done]);
        end
      end
    end
  end

endmodule

bind tb_l1_core tb_l1_bank_flip u_bank_flip ();
