// vector clock, never changed after it is shared
class rvm_tb_vc;
  int unsigned v[];

  function new(int unsigned n);
    v = new[n];
    foreach (v[i]) v[i] = 0;
  endfunction

  function rvm_tb_vc clone();
    rvm_tb_vc c = new(v.size());
    foreach (v[i]) c.v[i] = v[i];
    return c;
  endfunction

  function void merge(rvm_tb_vc other);
    foreach (v[i]) if (other.v[i] > v[i]) v[i] = other.v[i];
  endfunction
endclass
