class rvm_tb_warp;
  int index;
  rvm_tb_prog prog;
  int outstanding;
  int reads_outstanding;
  bit fence_open;
  int next_tag;
  bit tag_busy[256];

  function new(int index);
    this.index = index;
    foreach (tag_busy[i]) tag_busy[i] = 0;
    next_tag = 0;
  endfunction

  function int alloc_tag();
    for (int i = 0; i < 256; i++) begin
      int t = (next_tag + i) % 256;
      if (!tag_busy[t]) begin
        tag_busy[t] = 1;
        next_tag = (t + 1) % 256;
        return t;
      end
    end
    return -1;
  endfunction

  function void reset();
    outstanding = 0;
    reads_outstanding = 0;
    fence_open = 0;
    foreach (tag_busy[i]) tag_busy[i] = 0;
    prog = null;
  endfunction
endclass
