// replacement state of one L1 set, after the L1 replacement rule of the design rules
class rvm_tb_l1_set;
  int cache_ways = TB_L1_WAYS;
  longint unsigned line[TB_L1_WAYS];
  bit [3:0] valid[TB_L1_WAYS];
  bit [2:0] tree;

  // flash clear of an acquire or carve-out apply: the tree stays
  function void invalidate();
    foreach (valid[w]) valid[w] = '0;
  endfunction

  function void reset();
    invalidate();
    tree = '0;
  endfunction

  function int resident_way(longint unsigned line_addr);
    for (int w = 0; w < cache_ways; w++) if (valid[w] != 0 && line[w] == line_addr) return w;
    return -1;
  endfunction

  function int tree_way();
    bit pair = tree[0] ? tree[2] : tree[1];
    case (cache_ways)
      1: return 0;
      2: return int'(pair);
      3: return tree[0] ? 2 : int'(pair);
      default: return 2 * int'(tree[0]) + int'(pair);
    endcase
  endfunction

  function int victim(longint unsigned line_addr);
    int w = resident_way(line_addr);
    if (w >= 0) return w;
    for (int k = 0; k < cache_ways; k++) if (valid[k] == 0) return k;
    return tree_way();
  endfunction

  // away from the way, or toward it for the install of a STREAM miss
  function void touch(int way, bit toward);
    bit upper = way >= 2;
    bit odd = way % 2 == 1;
    tree[0] = toward ? upper : !upper;
    if (upper) tree[2] = toward ? odd : !odd;
    else tree[1] = toward ? odd : !odd;
  endfunction

  // a WG load of one sector: whether it hits, and the state after it
  function bit load(longint unsigned line_addr, int sector, bit stream, output int way);
    int resident = resident_way(line_addr);
    if (resident >= 0 && valid[resident][sector]) begin
      if (!stream) touch(resident, 0);
      way = resident;
      return 1;
    end
    way = victim(line_addr);
    if (way != resident) valid[way] = '0;
    line[way] = line_addr;
    valid[way][sector] = 1;
    touch(way, stream);
    return 0;
  endfunction
endclass
