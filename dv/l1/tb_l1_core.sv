module tb_l1_core;
  import rvm_pkg::*;

  localparam rvm_cfg_t CFG = RVM_CFG_DEFAULT;
  localparam int unsigned IndexW = $clog2(CFG.l1_mshrs);
  localparam int unsigned WaiterW = $clog2(RVM_SECTORS * CFG.l1_waiters);
  localparam int unsigned FreeW = $clog2(CFG.l1_mshrs + 1);
  localparam int unsigned SlotW = $clog2(CFG.l1_amo_slots);
  localparam int unsigned SendDepth = 6;
  localparam int unsigned LoadSpare = 3;
  localparam int unsigned SendFreeW = $clog2(SendDepth + LoadSpare + 2);
  localparam int unsigned WayBytes = CFG.l1_sets * RVM_LINE_BYTES;
  localparam int unsigned Rows = CFG.l1_sets * CFG.l1_ways;
  // With fewer than eight MSHRs the misses of test 19 cannot fill the sender up to the refetch
  // entry, so more stores stay in it instead.
  localparam int unsigned FewMshrStores = CFG.l1_mshrs < 8 ? 8 - CFG.l1_mshrs : 0;
  // Test 21 sends this many atomics to an SM port that takes half the beats, and each must be
  // answered within the limit. A returned atomic is answered before the other 31 slots have all
  // been answered once, about 62 cycles at that rate, and the flit queue and the round trip add
  // a few tens of cycles.
  localparam int unsigned AmoStream = 3000;
  localparam int unsigned AmoWaitLimit = 1000;
  // The tag record of test 22 may follow the two data records queued ahead of it and one that
  // entered the queue while its load went from T to H.
  localparam int unsigned TagRecordLimit = 4;

  logic clk = 0;
  logic rst_n = 0;
  always #5 clk = !clk;

  logic [2:0] carve_ways = 3'd4;
  logic invalidate = 0;
  logic lreq_valid = 0;
  logic lreq_ready;
  rvm_l1_lreq_t lreq;
  logic beat_valid;
  logic beat_ready;
  rvm_l1_beat_t beat;
  logic store_beat_valid, store_beat_ready, amo_beat_valid, amo_beat_ready;
  rvm_l1_pipe_pkg::rvm_l1_store_beat_t store_beat;
  rvm_l1_pipe_pkg::rvm_l1_amo_beat_t amo_beat;
  logic beat_offered, beat_locked;
  logic net_req_valid;
  rvm_req_flit_t net_req;
  logic net_req_credit = 0;
  logic [1:0] net_rsp_valid = 0;
  rvm_rsp_flit_t net_rsp[2];
  logic sysinv_valid = 0;
  logic sysinv_ready;
  logic [3:0] sysinv_slice = 0;
  logic err_valid;
  logic err_ready = 1;
  int record_gap = 0;
  rvm_err_rec_t err;
  logic pipe_idle, mshr_idle, sender_idle;

`include "tb_l1_wiring.svh"

  // ---------------------------------------------------------------- l2 model
  byte unsigned mem[logic [39:0]];
  logic [32:0] bad_lines[$];
  int fills_sent;
  int reads_of_line[logic [32:0]];
  int slow_delay = 0;
  int credit_delay = 0;
  int sysinv_flits[16];
  int reads_seen;
  int writes_seen;

  function automatic byte unsigned mem_byte(logic [39:0] addr);
    if (!mem.exists(addr)) mem[addr] = byte'(addr[7:0] ^ addr[15:8] ^ addr[23:16] ^ 8'h5a);
    return mem[addr];
  endfunction

  // program-order reference: stores and atomics take effect here when issued
  byte unsigned ref_mem[logic [39:0]];

  function automatic byte unsigned ref_byte(logic [39:0] addr);
    if (!ref_mem.exists(addr)) ref_mem[addr] = byte'(addr[7:0] ^ addr[15:8] ^ addr[23:16] ^ 8'h5a);
    return ref_mem[addr];
  endfunction

  function automatic logic is_bad(logic [32:0] line);
    foreach (bad_lines[i]) if (bad_lines[i] == line) return 1;
    return 0;
  endfunction

  typedef struct {
    int due;
    rvm_rsp_flit_t flit;
  } pending_t;
  pending_t port_queue[2][$];
  int credit_due[$];
  int cycle;

  task automatic schedule(int port, rvm_rsp_flit_t flit, int delay);
    pending_t item;
    item.due = cycle + delay;
    item.flit = flit;
    port_queue[port].push_back(item);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (net_req_valid) begin
      rvm_req_flit_t f;
      f = net_req;
      credit_due.push_back(cycle + 2 + credit_delay + $urandom_range(0, 3));
      case (f.kind)
        RVM_REQ_READ: begin
          reads_seen++;
          if (!reads_of_line.exists(f.line)) reads_of_line[f.line] = 0;
          reads_of_line[f.line]++;
          for (int s = 0; s < 4; s++) begin
            if (f.sectors[s]) begin
              rvm_rsp_flit_t r;
              r = '0;
              r.kind = RVM_RSP_FILL;
              r.port = f.id[0];
              r.id = f.id;
              r.sector = 2'(s);
              r.status = is_bad(f.line) ? RVM_ERR_DATA : RVM_ERR_NONE;
              for (int b = 0; b < 32; b++) r.data[8*b+:8] = mem_byte({f.line, 2'(s), 5'(b)});
              schedule(f.id[0], r, 4 + slow_delay + $urandom_range(0, 40));
            end
          end
        end
        RVM_REQ_WRITE: begin
          writes_seen++;
          for (int b = 0; b < 32; b++) begin
            if (f.byte_mask[b]) mem[{f.line, f.sector, 5'(b)}] = f.data[8*b+:8];
          end
        end
        RVM_REQ_ATOMIC: begin
          rvm_rsp_flit_t r;
          r = '0;
          r.kind = RVM_RSP_ATOMIC;
          r.port = f.id[0];
          r.id = f.id;
          for (int k = 0; k < 2; k++) begin
            if (f.amo_valid[k]) begin
              logic [39:0] a;
              logic [63:0] old, operand;
              int n;
              n = f.amo_wide ? 8 : 4;
              a = {f.line, f.sector, f.amo_word[k], 2'b00};
              old = '0;
              for (int b = 0; b < n; b++) old[8*b+:8] = mem_byte(a + 40'(b));
              operand = f.data[128*k+:64];
              r.data[64*k+:64] = old;
              if (f.amo == RVM_AMO_EXCH) old = operand;
              else old = old + operand;
              for (int b = 0; b < n; b++) mem[a+40'(b)] = old[8*b+:8];
            end
          end
          schedule(f.id[0], r, 4 + $urandom_range(0, 20));
        end
        default: sysinv_flits[f.dst]++;
      endcase
    end
  end

  always @(posedge clk) begin
    net_req_credit <= 0;
    if (credit_due.size() > 0 && credit_due[0] <= cycle) begin
      void'(credit_due.pop_front());
      net_req_credit <= 1;
    end
    for (int p = 0; p < 2; p++) begin
      net_rsp_valid[p] <= 0;
      foreach (port_queue[p][i]) begin
        if (port_queue[p][i].due <= cycle) begin
          net_rsp_valid[p] <= 1;
          net_rsp[p] <= port_queue[p][i].flit;
          if (port_queue[p][i].flit.kind == RVM_RSP_FILL) fills_sent++;
          port_queue[p].delete(i);
          break;
        end
      end
    end
  end

  // ---------------------------------------------------------------- requests and checks
  typedef enum {EXP_LOAD, EXP_STORE, EXP_ATOMIC, EXP_SHARED} exp_kind_e;
  typedef struct {
    exp_kind_e kind;
    rvm_l1_lreq_t req;
    logic [1:0][63:0] amo_expect;
    logic bad;
    int issued;
    logic [1023:0] snapshot;
  } outstanding_t;
  outstanding_t table_[64];
  logic [63:0] busy_prt;
  int errors;
  int beats_seen;
  int checks;
  int issued_count;
  byte unsigned shm[int];
  int shm_bad_bank = -1;
  int shm_bad_word = -1;
  int l1_parity_records, shm_parity_records;
  int backpressure = 0;
  int last_prt;

  function automatic byte unsigned shm_byte(int offset);
    if (!shm.exists(offset)) return 8'h00;
    return shm[offset];
  endfunction

  always @(posedge clk) beat_ready <= ($urandom_range(0, 99) >= backpressure);

  // with a record gap the record port takes one record every record_gap cycles
  always @(posedge clk) err_ready <= record_gap == 0 || cycle % record_gap == 0;

  // longest wait of an atomic from its line request to its beat
  int amo_wait_most;

  always @(posedge clk) begin
    if (rst_n && beat_valid && beat_ready) begin
      automatic int p = int'(beat.prt);
      beats_seen++;
      if (!busy_prt[p]) begin
        $display("ERROR %0t beat for idle prt %0d", $time, p);
        errors++;
      end else begin
        automatic outstanding_t o = table_[p];
        case (o.kind)
          EXP_LOAD: begin
            if (beat.kind != RVM_BEAT_LINE) begin
              $display("ERROR prt %0d expected LINE beat got %0d", p, beat.kind);
              errors++;
            end
            if (o.bad) begin
              if (beat.sector_err != o.req.sectors) begin
                $display("ERROR prt %0d sector_err %b expected %b", p, beat.sector_err, o.req.sectors);
                errors++;
              end
            end else begin
              for (int s = 0; s < 4; s++) begin
                if (o.req.sectors[s]) begin
                  for (int b = 0; b < 32; b++) begin
                    if (beat.data[8*(32*s+b)+:8] !== o.snapshot[8*(32*s+b)+:8]) begin
                      $display("ERROR %0t prt %0d line %h sector %0d byte %0d got %h expected %h",
                               $time, p, o.req.line, s, b, beat.data[8*(32*s+b)+:8],
                               o.snapshot[8*(32*s+b)+:8]);
                      errors++;
                      s = 4;
                      break;
                    end
                  end
                end
              end
              for (int l = 0; l < 32; l++) begin
                if (beat.lane_err[l] != RVM_ERR_NONE) begin
                  $display("ERROR prt %0d unexpected lane error", p);
                  errors++;
                  break;
                end
              end
              if (beat.sector_err != 0) begin
                $display("ERROR prt %0d unexpected sector error", p);
                errors++;
              end
              checks++;
            end
            if (beat.lanes != o.req.lanes) begin
              $display("ERROR prt %0d lanes %h expected %h", p, beat.lanes, o.req.lanes);
              errors++;
            end
          end
          EXP_STORE: begin
            if (beat.kind != RVM_BEAT_STORE || beat.lanes != o.req.lanes) begin
              $display("ERROR prt %0d expected STORE beat", p);
              errors++;
            end
            checks++;
          end
          EXP_ATOMIC: begin
            if (cycle - o.issued > amo_wait_most) amo_wait_most = cycle - o.issued;
            if (beat.kind != RVM_BEAT_LANES) begin
              $display("ERROR prt %0d expected LANES beat", p);
              errors++;
            end
            for (int k = 0; k < 2; k++) begin
              if (o.req.amo_valid[k] && beat.data[64*k+:64] !== o.amo_expect[k]) begin
                $display("ERROR prt %0d atomic slot %0d old %h expected %h", p, k,
                         beat.data[64*k+:64], o.amo_expect[k]);
                errors++;
              end
            end
            checks++;
          end
          EXP_SHARED: begin
            if (beat.kind != RVM_BEAT_SHARED || beat.lanes != o.req.lanes) begin
              $display("ERROR prt %0d expected SHARED beat", p);
              errors++;
            end
            if (o.req.op == RVM_OP_LOAD) begin
              for (int l = 0; l < 32; l++) begin
                if (o.req.lanes[l]) begin
                  automatic logic [63:0] e = '0;
                  automatic logic [63:0] known = '0;
                  automatic int n = 1 << o.req.size;
                  automatic int word;
                  automatic logic poisoned;
                  for (int b = 0; b < n; b++) begin
                    e[8*b+:8] = shm_byte(int'(o.req.shared_offset[l]) + b);
                    if (shm.exists(int'(o.req.shared_offset[l]) + b)) known[8*b+:8] = 8'hff;
                  end
                  word = int'(o.req.shared_offset[l]) / 4;
                  poisoned = (shm_bad_bank >= 0 && (word % 32 == shm_bad_bank
                      || (n == 8 && (word + 1) % 32 == shm_bad_bank))) || word == shm_bad_word;
                  if (poisoned) begin
                    if (beat.lane_err[l] != RVM_ERR_DATA) begin
                      $display("ERROR prt %0d shared lane %0d expected DATA error", p, l);
                      errors++;
                    end
                  end else if (((beat.data[64*l+:64] ^ e) & known) != 0
                      || (n < 8 && (beat.data[64*l+:64] >> (8 * n)) != 0)
                      || beat.lane_err[l] != RVM_ERR_NONE) begin
                    $display("ERROR prt %0d shared lane %0d got %h expected %h", p, l,
                             beat.data[64*l+:64], e);
                    errors++;
                  end
                end
              end
            end
            checks++;
          end
          default: ;
        endcase
        busy_prt[p] = 0;
      end
    end
  end

  task automatic send_lreq(rvm_l1_lreq_t r, outstanding_t o);
    automatic int p;
    // wait in simulated time for a free prt, so that lost beats end at the cycle watchdog
    while (busy_prt == '1) @(posedge clk);
    do begin
      p = $urandom_range(0, 63);
    end while (busy_prt[p]);
    r.prt = 6'(p);
    if (r.space == RVM_SPACE_GLOBAL) begin
      case (r.op)
        RVM_OP_LOAD: begin
          for (int b = 0; b < 128; b++) o.snapshot[8*b+:8] = ref_byte({r.line, 7'(b)});
        end
        RVM_OP_STORE: begin
          for (int b = 0; b < 128; b++) if (r.byte_mask[b]) ref_mem[{r.line, 7'(b)}] = r.data[8*b+:8];
        end
        default: begin
          for (int k = 0; k < 2; k++) begin
            if (r.amo_valid[k]) begin
              logic [39:0] a;
              logic [63:0] old;
              int n;
              n = r.size == RVM_SIZE_8 ? 8 : 4;
              a = {r.line, r.shared_offset[r.amo_lane[k]][6:2], 2'b00};
              old = '0;
              for (int b = 0; b < n; b++) old[8*b+:8] = ref_byte(a + 40'(b));
              o.amo_expect[k] = old;
              old = (r.amo == RVM_AMO_EXCH) ? r.data[128*k+:64] : old + r.data[128*k+:64];
              for (int b = 0; b < n; b++) ref_mem[a+40'(b)] = old[8*b+:8];
            end
          end
        end
      endcase
    end
    o.req = r;
    o.issued = cycle;
    table_[p] = o;
    last_prt = p;
    busy_prt[p] = 1;
    @(negedge clk);
    lreq = r;
    lreq_valid = 1;
    forever begin
      #2;
      if (lreq_ready) break;
      @(negedge clk);
    end
    @(posedge clk);
    #1;
    lreq_valid = 0;
    issued_count++;
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while ((busy_prt != 0 || !pipe_idle || !mshr_idle || !sender_idle) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 20000) begin
      $display("ERROR wait_idle timed out busy=%h pipe=%0d mshr=%0d sender=%0d", busy_prt,
               pipe_idle, mshr_idle, sender_idle);
      errors++;
    end
  endtask

  function automatic rvm_l1_lreq_t base_req();
    rvm_l1_lreq_t r;
    r = '0;
    r.space = RVM_SPACE_GLOBAL;
    r.scope = RVM_SCOPE_WG;
    r.policy = RVM_POL_NORMAL;
    r.size = RVM_SIZE_4;
    r.warp = 6'($urandom_range(0, 47));
    return r;
  endfunction

  function automatic logic [32:0] pick_line(int spread);
    // lines spread over a few sets so ways fill and evict
    return 33'h1000 + 33'($urandom_range(0, spread - 1)) * 33'h100 + 33'($urandom_range(0, 3));
  endfunction

  task automatic do_load(logic [32:0] line, rvm_policy_e policy = RVM_POL_NORMAL,
                         rvm_scope_e scope = RVM_SCOPE_WG, logic [3:0] sectors = 4'h0);
    rvm_l1_lreq_t r;
    outstanding_t o;
    r = base_req();
    r.op = RVM_OP_LOAD;
    r.line = line;
    r.policy = policy;
    r.scope = scope;
    r.sectors = sectors != 0 ? sectors : 4'($urandom_range(1, 15));
    r.lanes = $urandom;
    o.kind = EXP_LOAD;
    o.bad = is_bad(line);
    send_lreq(r, o);
  endtask

  task automatic do_store(logic [32:0] line);
    rvm_l1_lreq_t r;
    outstanding_t o;
    r = base_req();
    r.op = RVM_OP_STORE;
    r.line = line;
    r.lanes = $urandom;
    for (int w = 0; w < 32; w++) begin
      case ($urandom_range(0, 5))
        0: r.byte_mask[4*w+:4] = 4'hf;
        1: r.byte_mask[4*w+:4] = 4'($urandom);
        default: r.byte_mask[4*w+:4] = 4'h0;
      endcase
    end
    for (int b = 0; b < 128; b++) r.data[8*b+:8] = 8'($urandom);
    for (int s = 0; s < 4; s++) r.sectors[s] = |r.byte_mask[32*s+:32];
    o.kind = EXP_STORE;
    send_lreq(r, o);
  endtask

  task automatic do_atomic(logic [32:0] line);
    rvm_l1_lreq_t r;
    outstanding_t o;
    int sector;
    r = base_req();
    r.op = RVM_OP_ATOMIC;
    r.line = line;
    r.amo = $urandom_range(0, 1) ? RVM_AMO_ADD : RVM_AMO_EXCH;
    r.size = $urandom_range(0, 1) ? RVM_SIZE_8 : RVM_SIZE_4;
    sector = $urandom_range(0, 3);
    r.sectors = 4'(1 << sector);
    r.amo_valid = 2'($urandom_range(1, 3));
    r.amo_lane[0] = 5'($urandom_range(0, 15));
    r.amo_lane[1] = 5'($urandom_range(16, 31));
    for (int k = 0; k < 2; k++) begin
      int word;
      word = $urandom_range(0, 7);
      if (r.size == RVM_SIZE_8) word = word & 6;
      if (r.amo_valid[k]) r.lanes[r.amo_lane[k]] = 1;
      r.shared_offset[r.amo_lane[k]] = 17'({sector[1:0], word[2:0], 2'b00});
      r.data[128*k+:64] = {$urandom, $urandom};
    end
    o.kind = EXP_ATOMIC;
    send_lreq(r, o);
  endtask

  task automatic do_shared(logic store, rvm_size_e size, int conflict);
    rvm_l1_lreq_t r;
    outstanding_t o;
    int window;
    int n;
    window = (4 - int'(carve_ways)) * WayBytes;
    n = 1 << size;
    r = base_req();
    r.space = RVM_SPACE_SHARED;
    r.op = store ? RVM_OP_STORE : RVM_OP_LOAD;
    r.size = size;
    r.lanes = $urandom;
    for (int l = 0; l < 32; l++) begin
      int offset;
      if (conflict == 0) offset = l * n;
      else offset = $urandom_range(0, conflict - 1) * n;
      if (offset + n > window) offset = 0;
      r.shared_offset[l] = 17'(offset);
      r.data[64*l+:64] = {$urandom, $urandom};
    end
    if (store) begin
      for (int l = 0; l < 32; l++) begin
        if (r.lanes[l]) begin
          for (int b = 0; b < n; b++) shm[int'(r.shared_offset[l])+b] = r.data[64*l+8*b+:8];
        end
      end
    end
    o.kind = EXP_SHARED;
    send_lreq(r, o);
  endtask

  // ---------------------------------------------------------------- tests
  int hits, merges, allocs, closes, rmw_writes, shared_passes, retries, installs;
  always @(posedge clk) begin
    if (rst_n) begin
      hits += int'(u_pipe.hit);
      merges += int'(u_pipe.mshr_merge);
      allocs += int'(u_pipe.mshr_alloc);
`ifndef RVM_GATES_L1_MSHR
      closes += int'(u_pipe.mshr_close_line && u_mshr.match != 0);
`endif
`ifndef RVM_GATES_L1_ACCESS
      rmw_writes += int'(u_pipe.u_access.merge_write);
`endif
      shared_passes += int'(u_pipe.admit_shared);
      retries += int'(u_pipe.retry_push);
      installs += int'(u_pipe.u_decide.install);
    end
  end
  int held_flits, refetches_past_held, hold_full_owed, spare_cycles, owed_most;
  // the sender's fill from its free count, which a netlist of the sender also has
  int sender_used;
  assign sender_used = int'(SendDepth + LoadSpare + 1) - int'(send_free);
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_pipe.refetch_owed && int'(u_pipe.u_hold.fill) + sender_used > owed_most)
        owed_most = int'(u_pipe.u_hold.fill) + sender_used;
      hold_full_owed += int'(int'(u_pipe.u_hold.fill) + sender_used >= SendDepth + LoadSpare
                             && u_pipe.refetch_owed);
      spare_cycles += int'(int'(u_pipe.u_hold.fill) + sender_used > SendDepth);
      held_flits += int'(u_pipe.u_hold.push);
      refetches_past_held += int'(u_pipe.u_hold.refetch && u_pipe.u_hold.fill != 0);
    end
  end
  int hit_cycles;
  int admitted_in_sweep, sweep_cycles;

  // bad parity in every row of ways 2 and 3, which carve-out 2 gives to shared memory
  event break_shared_parity;
`ifdef RVM_GATES_L1_ACCESS
  always @(break_shared_parity) flip_banks(-1, CFG.l1_sets * 2, 1, 32, 1'b1);
`else
  for (genvar bank = 0; bank < CFG.l1_banks; bank++) begin : g_break
    always @(break_shared_parity) begin
      for (int row = CFG.l1_sets * 2; row < CFG.l1_sets * CFG.l1_ways; row++) begin
        u_pipe.u_access.u_banks.g_bank[bank].u_ram.memory[row][32+row%2] ^= 1'b1;
      end
    end
  end
`endif
  always @(posedge clk) begin
    if (rst_n && u_pipe.sweeping) begin
      sweep_cycles++;
      admitted_in_sweep += int'(u_pipe.u_admit.admit_lreq);
    end
  end

  // loads of a line that the pass in H evicts, in C (the tag write is forwarded in the same cycle)
  // and in T (forwarded from the registered write)
  localparam int unsigned SetW = $clog2(CFG.l1_sets);
  localparam int unsigned TagW = RVM_LINE_W - SetW;
  int behind_one, behind_two;
  always @(posedge clk) begin
    if (rst_n && u_pipe.tag_write && u_pipe.way_valid[u_pipe.tag_write_way] != '0) begin
      automatic logic [32:0] evicted = {
        u_pipe.u_tags.row[int'(u_pipe.tag_write_way)*(TagW+1)+:TagW], u_pipe.h_set
      };
      if (u_pipe.c_valid && u_pipe.c_pass.kind == rvm_l1_pipe_pkg::PASS_LOAD
          && u_pipe.c_pass.req.line == evicted) behind_one++;
      if (u_pipe.t_valid && u_pipe.t_pass.kind == rvm_l1_pipe_pkg::PASS_LOAD
          && u_pipe.t_pass.req.line == evicted) behind_two++;
    end
  end
  // passes whose valid bits, read in C, took the write or the flash clear of that cycle
  int valid_forwards, clear_forwards;
  always @(posedge clk) begin
    if (rst_n && u_pipe.u_tags.compare_valid) begin
      if (u_pipe.u_tags.clear) clear_forwards++;
      else if (u_pipe.valid_write && u_pipe.h_set == u_pipe.c_pass.req.line[SetW-1:0]) valid_forwards++;
    end
  end
  // sender heads taken from its staged RAM write, in the cycle after the push and the one after that
  int push_bypasses, stage_bypasses;
  always @(posedge clk) begin
`ifndef RVM_GATES_L1_SENDER
    if (rst_n && u_sender.head_valid) begin
      if (u_sender.u_queue.late) push_bypasses++;
      if (u_sender.u_queue.g_staged.stage_late) stage_bypasses++;
    end
`endif
  end
  int hits_before, misses_before;
  int hit_events, miss_events, parity_events, dropped_records;
  always @(posedge clk) begin
    if (rst_n) begin
      hit_events += int'(events.hit);
      miss_events += int'(events.miss);
      parity_events += int'(events.parity);
      dropped_records += int'(err_dropped);
    end
  end

  initial begin
    lreq = '0;
    busy_prt = 0;
    errors = 0;
    for (int p = 0; p < 2; p++) net_rsp[p] = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1;
    repeat (3) @(posedge clk);

    $display("test 1: loads, hits, merges and evictions");
    for (int i = 0; i < 3000; i++) do_load(pick_line(6), $urandom_range(0, 3) == 0 ? RVM_POL_STREAM
                                            : RVM_POL_NORMAL);
    wait_idle();

    $display("test 2: uncached and device-scope loads");
    for (int i = 0; i < 500; i++) do_load(pick_line(4), $urandom_range(0, 1) ? RVM_POL_UNCACHED
                                          : RVM_POL_NORMAL, $urandom_range(0, 1) ? RVM_SCOPE_DEV
                                          : RVM_SCOPE_WG);
    wait_idle();

    $display("test 3: stores and loads, one at a time");
    for (int i = 0; i < 1500; i++) begin
      automatic logic [32:0] line = pick_line(3);
      if ($urandom_range(0, 2) == 0) do_store(line);
      else do_load(line);
      wait_idle();
    end

    $display("test 4: atomics between loads, one at a time");
    for (int i = 0; i < 400; i++) begin
      automatic logic [32:0] line = pick_line(2);
      case ($urandom_range(0, 2))
        0: do_atomic(line);
        1: do_store(line);
        default: do_load(line);
      endcase
      wait_idle();
    end

    $display("test 5: loads with invalidates and backpressure");
    backpressure = 40;
    fork
      begin
        for (int i = 0; i < 2000; i++) do_load(pick_line(6));
      end
      begin
        repeat (200) begin
          repeat ($urandom_range(5, 40)) @(posedge clk);
          @(negedge clk);
          invalidate = 1;
          @(negedge clk);
          invalidate = 0;
        end
      end
    join
    backpressure = 0;
    wait_idle();

    $display("test 6: failed fill sectors");
    @(negedge clk);
    invalidate = 1;
    @(negedge clk);
    invalidate = 0;
    bad_lines.push_back(33'h1000);
    bad_lines.push_back(33'h1101);
    for (int i = 0; i < 500; i++) do_load(pick_line(2));
    wait_idle();
    bad_lines.delete();

    $display("test 7: shared memory");
    set_carve(3'd2);
    for (int i = 0; i < 300; i++) begin
      automatic int c = $urandom_range(0, 3);
      automatic int conflict = c == 0 ? 0 : c == 1 ? 8 : c == 2 ? 64 : 4096;
      do_shared($urandom_range(0, 1), rvm_size_e'($urandom_range(0, 3)), conflict);
      wait_idle();
    end
    for (int i = 0; i < 200; i++) do_load(pick_line(6));
    wait_idle();

    $display("test 9: loads, stores and atomics in flight together");
    backpressure = 30;
    fork
      begin
        for (int i = 0; i < 4000; i++) begin
          automatic logic [32:0] line = pick_line(3);
          case ($urandom_range(0, 5))
            0: do_atomic(line);
            1, 2: do_store(line);
            default: do_load(line, $urandom_range(0, 3) == 0 ? RVM_POL_STREAM : RVM_POL_NORMAL);
          endcase
        end
      end
      begin
        repeat (100) begin
          repeat ($urandom_range(20, 200)) @(posedge clk);
          @(negedge clk);
          invalidate = 1;
          @(negedge clk);
          invalidate = 0;
        end
      end
    join
    backpressure = 0;
    wait_idle();

    $display("test 8: hit throughput");
    set_carve(3'd4);
    for (int i = 0; i < 16; i++) begin
      automatic rvm_l1_lreq_t r = base_req();
      automatic outstanding_t o;
      r.op = RVM_OP_LOAD;
      r.line = 33'h4000 + 33'(i);
      r.sectors = 4'hf;
      r.lanes = '1;
      o.kind = EXP_LOAD;
      o.bad = 0;
      send_lreq(r, o);
    end
    wait_idle();
    hit_cycles = cycle;
    hits_before = hit_events;
    misses_before = miss_events;
    for (int i = 0; i < 512; i++) begin
      automatic rvm_l1_lreq_t r = base_req();
      automatic outstanding_t o;
      r.op = RVM_OP_LOAD;
      r.line = 33'h4000 + 33'(i % 16);
      r.sectors = 4'hf;
      r.lanes = '1;
      o.kind = EXP_LOAD;
      o.bad = 0;
      if (busy_prt == '1) @(posedge clk);
      while (busy_prt == '1) @(posedge clk);
      send_lreq(r, o);
    end
    wait_idle();
    hit_cycles = cycle - hit_cycles;
    $display("hit stream: 512 lines in %0d cycles", hit_cycles);
    if (hit_events - hits_before != 512 || miss_events != misses_before) begin
      $display("ERROR hit stream counted %0d hit and %0d miss events, expected 512 and 0",
               hit_events - hits_before, miss_events - misses_before);
      errors++;
    end

    $display("test 10: parity errors");
    for (int i = 0; i < 300; i++) do_load(pick_line(6));
    wait_idle();
`ifdef RVM_GATES_L1_ACCESS
    flip_banks(3, 0, 1, 0, 1'b0);
`else
    for (int row = 0; row < Rows; row++) u_pipe.u_access.u_banks.g_bank[3].u_ram.memory[row][0] ^= 1'b1;
`endif
    for (int i = 0; i < 600; i++) do_load(pick_line(6));
    wait_idle();
    if (retries == 0 || l1_parity_records == 0) begin
      $display("ERROR data parity not seen: retries %0d records %0d", retries, l1_parity_records);
      errors++;
    end
    begin
      automatic int records_before = l1_parity_records;
      for (int set = 0; set < CFG.l1_sets; set++) u_pipe.u_tags.u_ram.memory[set][0] ^= 1'b1;
      for (int i = 0; i < 600; i++) do_load(pick_line(6));
      wait_idle();
      if (l1_parity_records == records_before) begin
        $display("ERROR tag parity not seen");
        errors++;
      end
    end
    set_carve(3'd2);
    for (int i = 0; i < 20; i++) do_shared(1, RVM_SIZE_4, 64);
    do_shared(1, RVM_SIZE_4, 0);
    wait_idle();
`ifdef RVM_GATES_L1_ACCESS
    flip_banks(3, Rows / 2, 1, 17, 1'b0);
`else
    for (int row = Rows / 2; row < Rows; row++) u_pipe.u_access.u_banks.g_bank[3].u_ram.memory[row][17] ^= 1'b1;
`endif
    shm_bad_bank = 3;
    for (int i = 0; i < 40; i++) do_shared(0, rvm_size_e'($urandom_range(0, 3)), 64);
    wait_idle();
    if (shm_parity_records == 0) begin
      $display("ERROR shared parity not seen");
      errors++;
    end
    shm_bad_bank = -1;
    shm_bad_word = 3;
    do_shared_one(1, RVM_SIZE_1, 5, 13, 64'h77);
    wait_idle();
    do_shared_one(0, RVM_SIZE_4, 6, 12, 0);
    wait_idle();
    shm_bad_word = -1;
    do_shared_one(1, RVM_SIZE_4, 5, 12, 64'h12345678);
    wait_idle();
    do_shared_one(0, RVM_SIZE_4, 6, 12, 0);
    do_shared_one(0, RVM_SIZE_1, 7, 15, 0);
    wait_idle();
    $display("records: l1 parity %0d shared parity %0d", l1_parity_records, shm_parity_records);

    $display("test 11: system invalidates and slow credits");
    set_carve(3'd4);
    credit_delay = 30;
    fork
      begin
        for (int i = 0; i < 300; i++) begin
          automatic logic [32:0] line = pick_line(3);
          if ($urandom_range(0, 1) == 0) do_store(line);
          else do_load(line);
        end
      end
      begin
        for (int slice = 0; slice < 16; slice++) begin
          @(negedge clk);
          sysinv_slice = 4'(slice);
          sysinv_valid = 1;
          forever begin
            #2;
            if (sysinv_ready) break;
            @(negedge clk);
          end
          @(posedge clk);
          #1;
          sysinv_valid = 0;
          repeat ($urandom_range(0, 20)) @(posedge clk);
        end
      end
    join
    credit_delay = 0;
    wait_idle();
    for (int slice = 0; slice < 16; slice++) begin
      if (sysinv_flits[slice] != 1) begin
        $display("ERROR slice %0d got %0d system invalidates", slice, sysinv_flits[slice]);
        errors++;
      end
    end

    $display("test 12: misses closed by an invalidate or a store are not installed");
    begin
      automatic logic [32:0] line = 33'h7777;
      automatic int reads_before;
      slow_delay = 200;
      do_load(line, RVM_POL_NORMAL, RVM_SCOPE_WG, 4'hf);
      repeat (20) @(posedge clk);
      @(negedge clk);
      invalidate = 1;
      @(negedge clk);
      invalidate = 0;
      reads_before = reads_of_line[line];
      do_load(line, RVM_POL_NORMAL, RVM_SCOPE_WG, 4'hf);
      repeat (20) @(posedge clk);
      if (reads_of_line[line] != reads_before + 1) begin
        $display("ERROR load after an invalidate merged into an older miss");
        errors++;
      end
      wait_idle();
      slow_delay = 0;
      reads_before = reads_of_line[line];
      do_load(line, RVM_POL_NORMAL, RVM_SCOPE_WG, 4'hf);
      wait_idle();
      if (reads_of_line[line] != reads_before) begin
        $display("ERROR miss allocated after the invalidate was not installed");
        errors++;
      end
      line = 33'h7778;
      slow_delay = 100;
      do_load(line, RVM_POL_NORMAL, RVM_SCOPE_WG, 4'hf);
      repeat (20) @(posedge clk);
      do_store(line);
      wait_idle();
      slow_delay = 0;
      reads_before = reads_of_line[line];
      do_load(line, RVM_POL_NORMAL, RVM_SCOPE_WG, 4'hf);
      wait_idle();
      if (reads_of_line[line] != reads_before + 1) begin
        $display("ERROR miss closed by a store was installed");
        errors++;
      end
    end

    $display("test 13: a load refetched after a parity error stays ahead of a same-line store");
    for (int gap = 0; gap < 6; gap++) begin
      automatic logic [32:0] line = 33'h2340 + 33'(gap);
      automatic int retries_before;
      automatic logic [127:0] mask = '0;
      do_load(line, RVM_POL_NORMAL, RVM_SCOPE_WG, 4'hf);
      wait_idle();
      flip_line_word(line);
      retries_before = retries;
      mask[20+:8] = 8'hff;
      do_load(line, RVM_POL_NORMAL, RVM_SCOPE_WG, 4'hf);
      repeat (gap) @(posedge clk);
      do_store_mask(line, mask, table_[last_prt].req.warp);
      wait_idle();
      if (retries != retries_before + 1) begin
        $display("ERROR test 13 gap %0d: %0d parity retries, expected 1", gap, retries - retries_before);
        errors++;
      end
    end

    $display("test 14: a parity retry waits for an MSHR that only a replay can free");
    begin
      automatic logic [32:0] line = 33'h2400;
      do_load(line, RVM_POL_NORMAL, RVM_SCOPE_WG, 4'hf);
      wait_idle();
      slow_delay = 400;
      for (int i = 0; i < CFG.l1_mshrs - 1; i++) begin
        do_load(33'h3000 + 33'(i), RVM_POL_NORMAL, RVM_SCOPE_DEV, 4'h1);
      end
      flip_line_word(line);
      do_load(line, RVM_POL_NORMAL, RVM_SCOPE_WG, 4'hf);
      do_load(33'h3100, RVM_POL_NORMAL, RVM_SCOPE_DEV, 4'h1);
      repeat (20) @(posedge clk);
      if (mshr_free_count != 0 || !u_pipe.u_admit.retry_valid) begin
        $display("ERROR test 14 did not reach a full MSHR file with a retry waiting (free %0d retry %0d)",
                 mshr_free_count, u_pipe.u_admit.retry_valid);
        errors++;
      end
      wait_idle();
      slow_delay = 0;
    end

    $display("test 15: eight waiters on every sector of one miss, then a ninth and a tenth");
    begin
      automatic logic [32:0] line = 33'h2500;
      automatic int merges_before = merges;
      automatic int allocs_before = allocs;
      automatic int reads_before;
      slow_delay = 400;
      if (!reads_of_line.exists(line)) reads_of_line[line] = 0;
      reads_before = reads_of_line[line];
      for (int sector = 0; sector < 4; sector++) begin
        for (int i = 0; i < CFG.l1_waiters; i++) begin
          do_load(line, RVM_POL_NORMAL, RVM_SCOPE_WG, 4'(1 << sector));
        end
      end
      repeat (5) @(posedge clk);
      if (allocs - allocs_before != 1 || merges - merges_before != 4 * CFG.l1_waiters - 1) begin
        $display("ERROR test 15: %0d allocations and %0d merges for 32 waiters, expected 1 and 31",
                 allocs - allocs_before, merges - merges_before);
        errors++;
      end
      do_load(line, RVM_POL_NORMAL, RVM_SCOPE_WG, 4'h4);
      repeat (8) @(posedge clk);
      if (allocs - allocs_before != 2 || merges - merges_before != 4 * CFG.l1_waiters - 1) begin
        $display("ERROR test 15: the ninth waiter of a sector merged");
        errors++;
      end
      // the tenth takes the ninth's entry, which has room
      do_load(line, RVM_POL_NORMAL, RVM_SCOPE_WG, 4'h6);
      repeat (8) @(posedge clk);
      if (allocs - allocs_before != 2 || merges - merges_before != 4 * CFG.l1_waiters) begin
        $display("ERROR test 15: the tenth waiter did not join the ninth's entry");
        errors++;
      end
      if (reads_of_line[line] - reads_before != 6) begin
        $display("ERROR test 15: %0d reads of the line, expected 6", reads_of_line[line] - reads_before);
        errors++;
      end
      wait_idle();
      slow_delay = 0;

      // the full entry was sealed, not closed, so it installed every sector
      reads_before = reads_of_line[line];
      for (int sector = 0; sector < 4; sector++) begin
        do_load(line, RVM_POL_NORMAL, RVM_SCOPE_WG, 4'(1 << sector));
        wait_idle();
      end
      if (reads_of_line[line] - reads_before != 0) begin
        $display("ERROR test 15: %0d reads after the fills, expected none", reads_of_line[line] - reads_before);
        errors++;
      end
    end

    $display("test 16: loads of an evicted line one and two stages behind the install");
    begin
      automatic int rounds = 0;
      automatic int one_before = behind_one;
      automatic int two_before = behind_two;
      $display("earlier tests loaded an evicted line one stage behind its install %0d times, two stages behind %0d times",
               behind_one, behind_two);
      slow_delay = 0;
      while (rounds < 400 && (behind_one - one_before < 4 || behind_two - two_before < 4)) begin
        automatic logic [7:0] set = 8'(rounds % 64 + 64);
        automatic logic [32:0] resident[4];
        for (int way = 0; way < 4; way++) begin
          resident[way] = {25'(rounds * 8 + way + 1), set};
          do_load(resident[way], RVM_POL_NORMAL, RVM_SCOPE_WG, 4'hf);
        end
        wait_idle();
        do_load({25'(rounds * 8 + 5), set}, RVM_POL_NORMAL, RVM_SCOPE_WG, 4'hf);
        for (int i = 0; i < 96; i++) do_load(resident[i % 4], RVM_POL_NORMAL, RVM_SCOPE_WG, 4'hf);
        wait_idle();
        rounds++;
      end
      $display("in %0d rounds an evicted line was loaded one stage behind its install %0d times, two stages behind %0d times",
               rounds, behind_one - one_before, behind_two - two_before);
      if (behind_one == one_before || behind_two == two_before) begin
        $display("ERROR test 16: a load of the evicted line never followed its install closely");
        errors++;
      end
    end

    $display("test 17: cache passes go on while the shared rows are zeroed");
    begin
      automatic int admitted_before = admitted_in_sweep;
      automatic int sweep_before = sweep_cycles;
      -> break_shared_parity;
      set_carve(3'd2);
      for (int i = 0; i < 300; i++) do_load(pick_line(6));
      for (int word = 0; word < 8; word++) begin
        for (int b = 0; b < 4; b++) do_shared_one(1, RVM_SIZE_1, b, WayBytes / 8 * word + 4 * word + b, 64'(8'h30 + word * 4 + b));
      end
      for (int word = 0; word < 8; word++) do_shared_one(0, RVM_SIZE_4, word, WayBytes / 8 * word + 4 * word, 0);
      wait_idle();
      $display("%0d line requests admitted during %0d cycles of zeroing", admitted_in_sweep - admitted_before,
               sweep_cycles - sweep_before);
      if (admitted_in_sweep == admitted_before) begin
        $display("ERROR test 17: no line request was admitted while the shared rows were zeroed");
        errors++;
      end
    end

    $display("test 18: a store of the same warp right behind each load of its line");
    set_carve(3'd4);
    for (int round = 0; round < 2; round++) begin
      automatic int start;
      automatic int pairs = 256;
      automatic int held_before = held_flits;
      automatic int past_before = refetches_past_held;
      for (int i = 0; i < 16; i++) do_load(33'h5000 + 33'(i), RVM_POL_NORMAL, RVM_SCOPE_WG, 4'hf);
      wait_idle();
      // the second round flips a parity bit under every fourth line, so those loads refetch
      if (round == 1) for (int i = 0; i < 16; i += 4) flip_line_word(33'h5000 + 33'(i));
      start = cycle;
      for (int i = 0; i < pairs; i++) begin
        automatic logic [32:0] line = 33'h5000 + 33'(i % 16);
        automatic logic [127:0] mask = '0;
        mask[20+4*(i%3)+:4] = 4'hf;
        do_load(line, RVM_POL_NORMAL, RVM_SCOPE_WG, 4'h1);
        do_store_mask(line, mask, table_[last_prt].req.warp);
      end
      $display("load and store pairs, round %0d: %0d pairs admitted in %0d cycles", round, pairs,
               cycle - start);
      if (round == 0 && 2 * (cycle - start) > 5 * pairs) begin
        $display("ERROR test 18: %0d cycles for %0d pairs, more than 2.5 a pair", cycle - start, pairs);
        errors++;
      end
      wait_idle();
      $display("%0d flits held, %0d refetches passed a held flit", held_flits - held_before,
               refetches_past_held - past_before);
      if (held_flits == held_before || (round == 1 && refetches_past_held == past_before)) begin
        $display("ERROR test 18: no store was held behind a load, or no refetch passed a held store");
        errors++;
      end
    end

    $display("test 19: stores of the same warp right behind a load that fails its parity check, slow credits");
    for (int round = 0; round < 24; round++) begin
      automatic logic [32:0] line = 33'h5100 + 33'(round);
      automatic int retries_before = retries;
      do_load(line, RVM_POL_NORMAL, RVM_SCOPE_WG, 4'hf);
      wait_idle();
      flip_line_word(line);
      if (round < 8) begin
        // slow credits keep older flits in the sender, so the held ones and they fill the count
        credit_delay = round % 2 == 0 ? 30 : 0;
        for (int i = 0; i < 12; i++) begin
          do_store_mask(line + 33'h40, {4{32'h0000_000f << (4 * (i % 8))}}, table_[last_prt].req.warp);
        end
        do_load(line, RVM_POL_NORMAL, RVM_SCOPE_WG, 4'h1);
        for (int i = 0; i < 4 + round % 3; i++) begin
          automatic logic [127:0] mask = '0;
          mask[20+4*(i%3)+:4] = 4'hf;
          if (round >= 4) mask[64+4*i+:4] = 4'hf;
          do_store_mask(line, mask, table_[last_prt].req.warp);
        end
      end else begin
        // Sixteen older flits use up the credits, and a fifth store may stay in the sender. Misses
        // to fresh lines then take the loads' own entries, before the failing load and behind its
        // held stores, until the flits fill the sender up to the entry kept for the refetch.
        credit_delay = 60;
        for (int i = 0; i < 4 + round % 2 + FewMshrStores; i++) begin
          do_store_mask(line + 33'h40, {4{32'h0000_000f << (4 * (i % 4))}}, table_[last_prt].req.warp);
        end
        repeat (20) @(posedge clk);
        for (int i = 0; i < 2 + round % 2; i++) do_load(33'h5800 + 33'(8 * round + i), RVM_POL_NORMAL, RVM_SCOPE_WG, 4'h1);
        do_load(line, RVM_POL_NORMAL, RVM_SCOPE_WG, 4'h1);
        for (int i = 0; i < 1 + round / 2 % 2; i++) begin
          automatic logic [127:0] mask = '0;
          mask[20+4*i+:4] = 4'hf;
          do_store_mask(line, mask, table_[last_prt].req.warp);
        end
        for (int i = 0; i < 3 + round % 3; i++) do_load(33'h5804 + 33'(8 * round + i), RVM_POL_NORMAL, RVM_SCOPE_WG, 4'h1);
      end
      wait_idle();
      if (retries != retries_before + 1) begin
        $display("ERROR test 19 round %0d: %0d parity retries, expected 1", round, retries - retries_before);
        errors++;
      end
    end
    credit_delay = 0;
    $display("%0d cycles with the flit count full while a refetch was owed, at most %0d flits then",
             hold_full_owed, owed_most);
    if (hold_full_owed == 0) begin
      $display("ERROR test 19: the sender never filled up to the refetch entry while a refetch was owed");
      errors++;
    end

    $display("test 20: misses between T and H take the loads' own entries while stores fill the count, slow credits");
    begin
      automatic int spare_before = spare_cycles;
      credit_delay = 30;
      for (int round = 0; round < 4; round++) begin
        for (int i = 0; i < 10; i++) begin
          do_store_mask(33'h5900 + 33'(round), {4{32'h0000_000f << (4 * (i % 8))}}, rvm_warp_t'(round));
        end
        for (int i = 0; i < 6; i++) do_load(33'h5a00 + 33'(8 * round + i), RVM_POL_NORMAL, RVM_SCOPE_WG, 4'h3);
        do_load(33'h5900 + 33'(round), RVM_POL_NORMAL, RVM_SCOPE_WG, 4'hf);
        wait_idle();
      end
      credit_delay = 0;
      $display("%0d cycles with more than %0d flits in the sender and the hold queue", spare_cycles - spare_before,
               SendDepth);
      if (spare_cycles == spare_before) begin
        $display("ERROR test 20: no miss took an entry past the count of line requests");
        errors++;
      end
    end

    $display("test 21: a stream of atomics against a slow SM port");
    begin
      automatic int start = cycle;
      set_carve(3'd4);
      amo_wait_most = 0;
      backpressure = 50;
      for (int i = 0; i < AmoStream; i++) do_atomic(pick_line(6));
      backpressure = 0;
      wait_idle();
      $display("%0d atomics in %0d cycles, longest wait %0d cycles", AmoStream, cycle - start,
               amo_wait_most);
      if (amo_wait_most > AmoWaitLimit) begin
        $display("ERROR test 21: an atomic waited %0d cycles, more than %0d", amo_wait_most,
                 AmoWaitLimit);
        errors++;
      end
    end

    $display("test 22: a tag parity record among a stream of shared-memory parity records, slow record port");
    begin
      automatic logic [32:0] line = 33'h6a17;
      automatic int tags_before = tag_records;
      automatic int records_before;
      automatic int admitted_at;
      set_carve(3'd2);
      wait_idle();
      do_load(line, RVM_POL_NORMAL, RVM_SCOPE_WG, 4'hf);
      wait_idle();
`ifdef RVM_GATES_L1_ACCESS
      flip_banks(3, Rows / 2, 1, 17, 1'b0);
`else
      for (int row = Rows / 2; row < Rows; row++) u_pipe.u_access.u_banks.g_bank[3].u_ram.memory[row][17] ^= 1'b1;
`endif
      shm_bad_bank = 3;
      record_gap = 12;
      for (int i = 0; i < 240; i++) begin
        if (i == 40) begin
          u_pipe.u_tags.u_ram.memory[line[SetW-1:0]][0] ^= 1'b1;
          do_load(line, RVM_POL_NORMAL, RVM_SCOPE_WG, 4'hf);
          records_before = records_seen;
          admitted_at = cycle;
        end
        do_shared_one(0, RVM_SIZE_4, 3, 12, 0);
      end
      record_gap = 0;
      wait_idle();
      shm_bad_bank = -1;
      if (tag_records != tags_before + 1) begin
        $display("ERROR test 22: %0d tag parity records, expected 1", tag_records - tags_before);
        errors++;
      end else begin
        $display("the tag parity record left as record %0d after its load, %0d cycles later",
                 tag_record_at - records_before, tag_record_cycle - admitted_at);
        if (tag_record_at - records_before > TagRecordLimit) begin
          $display("ERROR test 22: %0d records left before the tag parity record, more than %0d",
                   tag_record_at - records_before - 1, TagRecordLimit - 1);
          errors++;
        end
      end
    end

    if (parity_events != l1_parity_records + shm_parity_records + dropped_records) begin
      $display("ERROR %0d parity events for %0d records and %0d dropped", parity_events,
               l1_parity_records + shm_parity_records, dropped_records);
      errors++;
    end
    $display("parity events %0d, dropped records %0d", parity_events, dropped_records);

    $display("valid bits read in C with the write of H %0d times, with the flash clear %0d times",
             valid_forwards, clear_forwards);
    if (valid_forwards == 0 || clear_forwards == 0) begin
      $display("ERROR the valid bits read in C never took a write or a clear of the same cycle");
      errors++;
    end
`ifdef RVM_GATES_L1_SENDER
    $display("sender bypasses not counted, as the sender is a netlist");
`else
    $display("sender heads bypassed from the push %0d times, from the staged write %0d times",
             push_bypasses, stage_bypasses);
    if (push_bypasses == 0 || stage_bypasses == 0) begin
      $display("ERROR the sender head never came from one of the two bypass registers");
      errors++;
    end
`endif
`ifdef RVM_GATES_L1_MSHR
    $display("closes not counted, as the MSHR unit is a netlist");
`endif
`ifdef RVM_GATES_L1_ACCESS
    $display("merge writes not counted, as the access unit is a netlist");
`endif
    $display("events: hits %0d merges %0d allocations %0d closes %0d merge writes %0d shared passes %0d retries %0d installs %0d",
             hits, merges, allocs, closes, rmw_writes, shared_passes, retries, installs);
    $display("done: %0d requests, %0d beats, %0d checked, %0d reads, %0d writes, %0d errors",
             issued_count, beats_seen, checks, reads_seen, writes_seen, errors);
    if (errors == 0) begin
      $display("1 passed, 0 failed");
      $finish;
    end else begin
      $display("0 passed, 1 failed");
      $fatal(1, "core bench failed");
    end
  end

  // cycle watchdog: a request outstanding for 20,000 cycles without any beat fails the bench
  int quiet_cycles = 0;
  always @(posedge clk) begin
    if (beat_valid && beat_ready || issued_count == beats_seen) quiet_cycles <= 0;
    else quiet_cycles <= quiet_cycles + 1;
    if (quiet_cycles > 20000) begin
      $display("ERROR watchdog: %0d requests without a beat for 20000 cycles", issued_count - beats_seen);
      $display("0 passed, 1 failed");
      $fatal(1, "core bench cycle watchdog");
    end
  end

  initial begin
    #20000000;
    $display("ERROR watchdog");
    $display("0 passed, 1 failed");
    $fatal(1, "core bench watchdog");
  end

  // a tag record has syndrome bit 7 clear, a data record has it set
  int records_seen, tag_records, tag_record_at, tag_record_cycle;
  always @(posedge clk) begin
    if (rst_n && err_valid && err_ready) begin
      records_seen++;
      if (err.event_type == RVM_EV_L1_PARITY && !err.syndrome[7]) begin
        tag_records++;
        tag_record_at = records_seen;
        tag_record_cycle = cycle;
      end
      if (err.event_type == RVM_EV_L1_PARITY) l1_parity_records++;
      else if (err.event_type == RVM_EV_SHM_PARITY) shm_parity_records++;
      else begin
        $display("ERROR unexpected record %0d", err.event_type);
        errors++;
      end
    end
  end

  // flip one parity bit of word 5 in every way of the line's set, so the next hit on it fails
  task automatic flip_line_word(logic [32:0] line);
`ifdef RVM_GATES_L1_ACCESS
    flip_banks(5, int'(line[SetW-1:0]), CFG.l1_sets, 32, 1'b0);
`else
    for (int way = 0; way < CFG.l1_ways; way++) begin
      u_pipe.u_access.u_banks.g_bank[5].u_ram.memory[way*CFG.l1_sets+int'(line[SetW-1:0])][32] ^= 1'b1;
    end
`endif
  endtask

`ifdef RVM_GATES_L1_ACCESS
  // The banks of the access unit's netlist are macros with escaped names, so the flips are
  // queued for tb_l1_bank_flip, which names each of them. A request flips one bit (bit_index, or
  // bit_index + row % 2 for a parity pair) in every stride-th row from first to the last row, in
  // one bank or in every bank (-1).
  int flip_bank[$];
  int flip_first[$];
  int flip_stride[$];
  int flip_bit[$];
  bit flip_pair[$];
  event bank_flip;

  task automatic flip_banks(int bank, int first, int stride, int bit_index, bit pair);
    flip_bank.push_back(bank);
    flip_first.push_back(first);
    flip_stride.push_back(stride);
    flip_bit.push_back(bit_index);
    flip_pair.push_back(pair);
    -> bank_flip;
  endtask
`endif

  // a carve-out change clears the valid bits, as the scope engine's apply does
  task automatic set_carve(logic [2:0] ways);
    @(negedge clk);
    carve_ways = ways;
    shm.delete();
    invalidate = 1;
    @(negedge clk);
    invalidate = 0;
  endtask

  task automatic do_store_mask(logic [32:0] line, logic [127:0] mask, rvm_warp_t warp);
    rvm_l1_lreq_t r;
    outstanding_t o;
    r = base_req();
    r.op = RVM_OP_STORE;
    r.warp = warp;
    r.line = line;
    r.lanes = 32'h1;
    r.byte_mask = mask;
    for (int b = 0; b < 128; b++) r.data[8*b+:8] = 8'($urandom);
    for (int s = 0; s < 4; s++) r.sectors[s] = |r.byte_mask[32*s+:32];
    o.kind = EXP_STORE;
    send_lreq(r, o);
  endtask

  task automatic do_shared_one(logic store, rvm_size_e size, int lane, int offset, logic [63:0] data);
    rvm_l1_lreq_t r;
    outstanding_t o;
    r = base_req();
    r.space = RVM_SPACE_SHARED;
    r.op = store ? RVM_OP_STORE : RVM_OP_LOAD;
    r.size = size;
    r.lanes = 32'(1) << lane;
    r.shared_offset[lane] = 17'(offset);
    r.data[64*lane+:64] = data;
    if (store) for (int b = 0; b < (1 << size); b++) shm[offset+b] = data[8*b+:8];
    o.kind = EXP_SHARED;
    send_lreq(r, o);
  endtask

endmodule
