// AXI backing store shared by every port
class rvm_tb_mem;
  logic [7:0] data[longint unsigned];
  bit poison[longint unsigned];

  function logic [7:0] read(longint unsigned addr);
    if (data.exists(addr)) return data[addr];
    return initial_byte(addr);
  endfunction

  function void write(longint unsigned addr, logic [7:0] value);
    data[addr] = value;
  endfunction

  function bit poisoned(longint unsigned sector_addr);
    return poison.exists(sector_addr) && poison[sector_addr];
  endfunction
endclass
