// STREAM line loads of consecutive lines, one sequence shared by every warp that runs the
// program, until stopped
class rvm_tb_prog_stream extends rvm_tb_prog;
  longint unsigned base;
  longint unsigned lines;
  bit stopped;

  function new(longint unsigned base);
    this.base = base;
  endfunction

  virtual function rvm_tb_op next(rvm_tb_env env, int sm, int warp, int outstanding,
                                  longint unsigned now);
    rvm_tb_op o;
    if (stopped) return null;
    o = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_WG, RVM_POL_STREAM);
    for (int i = 0; i < RVM_LANES; i++) set_lane(o, i, base + 128 * lines + 4 * i);
    lines++;
    return o;
  endfunction

  virtual function bit finished();
    return stopped;
  endfunction
endclass
