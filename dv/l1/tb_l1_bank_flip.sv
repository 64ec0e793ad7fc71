module tb_l1_bank_flip;

  int bank = -1;
  int done = 0;

  // bank number from the macro's instance name
  initial begin
    automatic string path = $sformatf("%m");
    for (int i = 0; i + 7 < path.len(); i++) begin
      if (path.substr(i, i + 6) == "g_bank[") begin
        bank = path.substr(i + 7, path.len() - 1).atoi();
        break;
      end
    end
    if (bank >= 0 && tb_l1_core.Rows != 256)
      $fatal(1, "tb_l1_bank_flip: %0d rows per bank, not one macro of 256", tb_l1_core.Rows);
  end

  always @(tb_l1_core.bank_flip) begin
    for (; done < tb_l1_core.flip_bank.size(); done++) begin
      automatic int target = tb_l1_core.flip_bank[done];
      automatic int stride = tb_l1_core.flip_stride[done];
      automatic int bit_index = tb_l1_core.flip_bit[done];
      automatic bit pair = tb_l1_core.flip_pair[done];
      if (bank < 0 || (target >= 0 && target != bank)) continue;
      for (int row = tb_l1_core.flip_first[done]; row < 256; row += stride) begin
        fakeram7_256x34.memory[row][bit_index+(pair?row%2 : 0)] ^= 1'b1;
      end
    end
  end

endmodule

bind fakeram7_256x34 tb_l1_bank_flip u_flip ();
