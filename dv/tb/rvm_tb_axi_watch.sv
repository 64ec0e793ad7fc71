// AXI traffic per line and beat totals, seen at the port handshakes
class rvm_tb_axi_watch;
  rvm_tb_env env;

  int unsigned reads_of[longint unsigned];
  longint unsigned sector_read_cycles[longint unsigned][$];
  int unsigned writes_of[longint unsigned];
  longint unsigned last_write_response[longint unsigned];
  longint unsigned read_beats;
  longint unsigned write_beats;
  longint unsigned write_responses;

  // cycles of requests accepted at the SM ports while a window is open
  bit window_open;
  longint unsigned window_accepts[$];

  int unsigned seen_bursts[];
  int unsigned seen_read_beats[];
  longint unsigned seen_accepts;
  bit running;

  function new(rvm_tb_env env);
    this.env = env;
    seen_bursts = new[env.num_ports];
    seen_read_beats = new[env.num_ports];
    foreach (seen_bursts[p]) begin
      seen_bursts[p] = env.axis[p].write_bursts;
      seen_read_beats[p] = env.axis[p].read_beats;
    end
    seen_accepts = env.requests_accepted;
  endfunction

  function void clear();
    reads_of.delete();
    sector_read_cycles.delete();
    writes_of.delete();
    last_write_response.delete();
    read_beats = 0;
    write_beats = 0;
    write_responses = 0;
  endfunction

  function int unsigned reads(longint unsigned line_addr);
    return reads_of.exists(line_addr) ? reads_of[line_addr] : 0;
  endfunction

  // AR transfers that covered a sector within a span of cycles
  function int unsigned sector_reads(longint unsigned sector, longint unsigned first,
                                     longint unsigned last);
    int unsigned n = 0;
    if (!sector_read_cycles.exists(sector)) return 0;
    foreach (sector_read_cycles[sector][i])
      if (sector_read_cycles[sector][i] >= first && sector_read_cycles[sector][i] <= last) n++;
    return n;
  endfunction

  function int unsigned writes(longint unsigned line_addr);
    return writes_of.exists(line_addr) ? writes_of[line_addr] : 0;
  endfunction

  function void open_window();
    window_open = 1;
    window_accepts.delete();
  endfunction

  function void close_window();
    window_open = 0;
  endfunction

  task run();
    running = 1;
    forever begin
      @(env.tick);
      sample ();
    end
  endtask

  function void sample ();
    if (env.requests_accepted != seen_accepts) begin
      if (window_open) window_accepts.push_back(env.cycle);
      seen_accepts = env.requests_accepted;
    end
    foreach (env.axis[p]) begin
      rvm_tb_axi a = env.axis[p];
      if (!env.in_reset) begin
        if (a.ar_valid_in && a.ar_ready) begin
          longint unsigned line_addr = longint'(a.ar_in.addr) & ~longint'(127);
          reads_of[line_addr] = reads(line_addr) + 1;
          for (int k = 0; k <= int'(a.ar_in.len); k++)
            sector_read_cycles[(longint'(a.ar_in.addr) & ~longint'(31)) + 32 * k].push_back(env.cycle);
        end
        if (a.aw_valid_in && a.aw_ready) begin
          longint unsigned line_addr = longint'(a.aw_in.addr) & ~longint'(127);
          writes_of[line_addr] = writes(line_addr) + 1;
        end
        if (a.w_valid_in && a.w_ready) write_beats++;
        if (a.write_bursts != seen_bursts[p]) begin
          last_write_response[longint'(a.b_current.addr)&~longint'(127)] = env.cycle;
          write_responses += a.write_bursts - seen_bursts[p];
        end
        read_beats += a.read_beats - seen_read_beats[p];
      end
      seen_bursts[p] = a.write_bursts;
      seen_read_beats[p] = a.read_beats;
    end
  endfunction
endclass
