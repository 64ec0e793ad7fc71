class rvm_tb_env;
  int num_sms;
  int num_slices;
  int num_ports;
  int num_warps;
  int slice_bits;
  int set_bits;
  int unsigned rd_ids;
  int unsigned rd_sectors;
  int unsigned wr_ids;
  longint unsigned seed;
  string test_name;

  rvm_tb_rng rng;
  rvm_tb_sm sms[];
  rvm_tb_axi axis[];
  rvm_tb_mem mem;
  rvm_tb_apb apb;
  rvm_tb_ref ref_model;
  rvm_tb_scoreboard sb;

  longint unsigned cycle;
  int unsigned errors;

  // irq as sampled this cycle, and the slice hash the AXI checks use
  bit irq_in;
  bit hash_active;
  bit flags[int];
  bit private_words[longint unsigned];
  int write_open[longint unsigned];
  event tick;

  // reset control
  int reset_request;
  bit in_reset = 1;
  bit rst_n;
  longint unsigned since_reset;

  // release latency probe
  bit probe_valid[];
  rvm_rsp_flit_t probe_flit[];
  longint unsigned last_ack[][TB_WARPS];
  longint unsigned last_read[][TB_WARPS];
  int release_latency_max = -1;
  int release_latency_count;
  int unsigned acks_seen;
  int release_late_count;
  int unsigned release_after_read;
  string release_worst;

  // L2 entries (set * l2_ways + way) whose tag names a line when a lookup of the line hits,
  // while entry_watch is set
  bit entry_probe;
  bit entry_watch;
  bit line_entries[longint unsigned][int unsigned];

  // error records drained during traffic
  rvm_err_rec_t seen_records[$];
  bit collecting;
  bit collector_running;
  longint unsigned queue_empty_cycle;
  int unsigned overflow_count;

  // fault injection: plusargs of the RAM hook and lanes answered with DATA
  int unsigned flip_width;
  int unsigned flip_single_ppm;
  int unsigned flip_double_ppm;
  bit defer_data;
  bit shm_parity_ok;
  int unsigned shm_data_lanes;
  longint unsigned data_sectors[$];
  string data_lane_text[$];

  // a port fault of the top that has not been applied yet
  bit port_fault_pending;

  // AXI write beats per sector with WUSER and full strobes, in arrival order
  bit log_writes;
  longint unsigned written_sector[$];
  bit written_user[$];
  bit written_full[$];
  logic [31:0] written_strb[$];
  longint unsigned written_cycle[$];

  // throughput counters
  longint unsigned load_bytes;
  longint unsigned beat_bytes;
  longint unsigned read_beats_total;
  longint unsigned requests_accepted;

  // longest wait of a load from acceptance to its last beat
  longint unsigned load_wait_max;
  string load_wait_worst;

  // cycle of the last AR of each line, while log_reads is set
  bit log_reads;
  longint unsigned read_address_cycle[longint unsigned];

  // response flits into each L1, from the probe nets
  int unsigned l1_flits[];

  int unsigned knowledge[];
  longint unsigned knowledge_cycle;
  bit knowledge_valid;

  function new(int num_sms, int num_slices, int num_ports, int num_warps, int l2_sets,
               int unsigned rd_ids, int unsigned rd_sectors, int unsigned wr_ids,
               longint unsigned seed);
    this.num_sms = num_sms;
    this.num_slices = num_slices;
    this.num_ports = num_ports;
    this.num_warps = num_warps;
    this.slice_bits = $clog2(num_slices);
    this.set_bits = $clog2(l2_sets);
    this.rd_ids = rd_ids;
    this.rd_sectors = rd_sectors;
    this.wr_ids = wr_ids;
    this.seed = seed;
    rng = new(seed);
    mem = new();
    ref_model = new(this, num_sms, num_warps);
    sb = new(this, ref_model, num_sms);
    apb = new(this);
    sms = new[num_sms];
    foreach (sms[i]) sms[i] = new(this, i, seed * 1000 + 17 * i + 1);
    axis = new[num_ports];
    foreach (axis[i]) axis[i] = new(this, i, mem, seed * 1000 + 31 * i + 500);
    probe_valid = new[2 * num_sms];
    probe_flit = new[2 * num_sms];
    l1_flits = new[num_sms];
    last_ack = new[num_sms];
    foreach (last_ack[s, w]) last_ack[s][w] = 0;
    last_read = new[num_sms];
    foreach (last_read[s, w]) last_read[s][w] = 0;
    void'($value$plusargs("rvm_flip_width=%d", flip_width));
    void'($value$plusargs("rvm_flip_single_ppm=%d", flip_single_ppm));
    void'($value$plusargs("rvm_flip_double_ppm=%d", flip_double_ppm));
  endfunction

  function void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    $fflush();
    if (errors >= MAX_ERRORS) begin
      $display("test-top: %s FAIL after %0d errors", test_name, errors);
      $fflush();
      $fatal(1, "too many errors");
    end
  endfunction

  // a watchdog expiry ends the test at once
  function void hang(string msg);
    int shown = 0;
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    foreach (sb.inflight[s]) begin
      foreach (sb.inflight[s][k]) begin
        if (shown < 12)
          $display(
              "  waiting: %s since cycle %0d",
              sb.inflight[s][k].describe(),
              sb.inflight[s][k].accept_cycle
          );
        shown++;
      end
    end
    $display("  %0d requests waiting", shown);
    $display("test-top: %s FAIL, watchdog", test_name);
    $fflush();
    $fatal(1, "watchdog");
  endfunction

  function void note(string msg);
    $display("cycle %0d: %s", cycle, msg);
    $fflush();
  endfunction

  function bit flag_set(int f);
    return flags.exists(f) && flags[f];
  endfunction

  function void set_flag(int f);
    flags[f] = 1;
  endfunction

  function bit amo_private(longint unsigned word);
    return private_words.exists(word);
  endfunction

  function void open_write(longint unsigned line, int port);
    if (write_open.exists(line))
      fail($sformatf("axi%0d second write to line %h while one is outstanding", port, line << 7));
    write_open[line] = port;
  endfunction

  function void close_write(longint unsigned line);
    if (write_open.exists(line)) write_open.delete(line);
  endfunction

  function void note_read_beat(int port);
    read_beats_total++;
  endfunction

  // smallest knowledge of each warp over every observer that can still load
  function uint_list_t global_knowledge();
    if (knowledge_valid && cycle - knowledge_cycle < 64) return knowledge;
    knowledge = new[ref_model.total + 1];
    foreach (knowledge[x]) knowledge[x] = 32'hFFFF_FFFF;
    foreach (sms[s]) begin
      foreach (sms[s].warps[w]) begin
        int g = s * TB_WARPS + w;
        if (sms[s].warps[w].prog == null) continue;
        foreach (knowledge[x]) begin
          int unsigned k = (x == g) ? ref_model.seq[g] : ref_model.vc_full[g].v[x];
          if (k < knowledge[x]) knowledge[x] = k;
        end
      end
    end
    foreach (sb.inflight[s]) begin
      foreach (sb.inflight[s][key]) begin
        rvm_tb_op op = sb.inflight[s][key];
        foreach (knowledge[x]) begin
          int unsigned k = (x == op.gwarp) ? op.seq - 1 : op.vc.v[x];
          if (k < knowledge[x]) knowledge[x] = k;
        end
      end
    end
    knowledge_cycle = cycle;
    knowledge_valid = 1;
    return knowledge;
  endfunction

  function void accept(int sm, rvm_tb_op op);
    rvm_tb_warp warp = sms[sm].warps[op.issuer];
    op.gwarp = sm * TB_WARPS + int'(op.req.warp);
    op.accept_cycle = cycle;
    op.accepted = 1;
    ref_model.accept(op, cycle);
    if (op.req.op == RVM_OP_FENCE) warp.fence_open = 1;
    if (!op.malformed && (op.req.op == RVM_OP_LOAD || op.req.op == RVM_OP_ATOMIC))
      warp.reads_outstanding++;
    if (op.req.space == RVM_SPACE_SHARED && op.mode_window) op.shared_unknown = 1;
    sb.add(op);
    sb.last_progress = cycle;
    requests_accepted++;
  endfunction

  function void note_done(rvm_tb_op op);
    if (op.req.op != RVM_OP_LOAD || op.malformed) return;
    load_bytes += $countones(op.active) * size_bytes(op.req.size);
    if (op.done_cycle - op.accept_cycle > load_wait_max) begin
      load_wait_max = op.done_cycle - op.accept_cycle;
      load_wait_worst = $sformatf("%s line %h accepted at cycle %0d", op.describe(), first_line(op),
                                  op.accept_cycle);
    end
  endfunction

  // line of the lowest lane of a request
  function longint unsigned first_line(rvm_tb_op op);
    for (int i = 0; i < RVM_LANES; i++)
    if (op.req.lane_mask[i]) return longint'(op.req.lane[i].addr) & ~longint'(127);
    return 0;
  endfunction

  function void note_read_address(longint unsigned addr, longint unsigned now);
    if (log_reads) read_address_cycle[addr&~longint'(127)] = now;
  endfunction

  function void note_fence_done(rvm_tb_op op, longint unsigned now);
    rvm_tb_warp warp = sms[op.sm].warps[op.issuer];
    warp.fence_open = 0;
    // an acq_rel response also waits for its acquire, so only plain releases are timed
    if (op.malformed || op.req.sem != RVM_SEM_RELEASE || op.req.scope == RVM_SCOPE_WG) return;
    begin
      longint unsigned ack = last_ack[op.sm][op.req.warp];
      longint unsigned read = last_read[op.sm][op.req.warp];
      longint unsigned from = (read > ack) ? read : ack;
      int latency;
      if (from <= op.accept_cycle) return;
      latency = int'(now - from);
      if (read > ack) release_after_read++;
      if (latency > release_latency_max) begin
        release_latency_max = latency;
        release_worst = $sformatf(
            "%s accepted %0d, last ack %0d, last load or atomic %0d, answered %0d",
            op.describe(),
            op.accept_cycle,
            ack,
            read,
            now
        );
      end
      if (latency > 12) release_late_count++;
      release_latency_count++;
    end
  endfunction

  // final beat of a load or atomic at the SM port
  function void note_read_done(rvm_tb_op op, longint unsigned now);
    if (op.malformed || !(op.req.op == RVM_OP_LOAD || op.req.op == RVM_OP_ATOMIC)) return;
    last_read[op.sm][op.req.warp] = now;
  endfunction

  // a lane answered with DATA where only a record can justify it
  function void defer_data_lane(rvm_tb_op op, int lane);
    longint unsigned sector = longint'(op.req.lane[lane].addr) & ~longint'(31);
    data_sectors.push_back(sector);
    data_lane_text.push_back(
        $sformatf(
        "%s lane %0d addr %h at cycle %0d", op.describe(), lane, op.req.lane[lane].addr, cycle));
  endfunction

  function void log_write_beat(longint unsigned sector, bit user, logic [31:0] strb);
    if (!log_writes) return;
    written_sector.push_back(sector);
    written_user.push_back(user);
    written_full.push_back(&strb);
    written_strb.push_back(strb);
    written_cycle.push_back(cycle);
  endfunction

  // record queue drained in the background while traffic runs
  task collect_records();
    rvm_err_rec_t rec;
    bit valid;
    collector_running = 1;
    while (collecting) begin
      read_record(rec, valid);
      if (valid) seen_records.push_back(rec);
      else begin
        queue_empty_cycle = cycle;
        wait_cycles(4);
      end
    end
    collector_running = 0;
  endtask

  task start_collector();
    collecting = 1;
    fork
      collect_records();
    join_none
    while (!collector_running) @(tick);
  endtask

  // stop the collector, empty the queue and add up the dropped records
  task stop_collector();
    rvm_err_rec_t recs[$];
    logic [31:0] dropped;
    collecting = 0;
    while (collector_running) @(tick);
    wait_cycles(200);
    drain_records(recs);
    foreach (recs[i]) seen_records.push_back(recs[i]);
    csr_read(CSR_ERR_OVERFLOW, dropped);
    overflow_count += dropped[15:0];
    if (dropped != 0) csr_write(CSR_ERR_OVERFLOW, 0);
  endtask

  // wait until every record made so far has been read
  task settle_records();
    longint unsigned start;
    wait_cycles(100);
    start = cycle;
    while (queue_empty_cycle <= start) begin
      @(tick);
      if (cycle - start > 20000) begin
        fail("error queue not drained after 20000 cycles");
        return;
      end
    end
  endtask

  function int count_records(rvm_event_e ev, longint unsigned addr = 0, bit any_addr = 1);
    int n = 0;
    foreach (seen_records[i])
    if (seen_records[i].event_type == ev && (any_addr || longint'(seen_records[i].addr) == addr))
      n++;
    return n;
  endfunction

  // every DATA lane needs a record of its sector that allows it
  function void check_data_lanes();
    int unmatched = 0;
    foreach (data_sectors[i]) begin
      longint unsigned a = data_sectors[i];
      if (count_records(
              RVM_EV_ECC_DOUBLE, a, 0
          ) + count_records(
              RVM_EV_POISON_READ, a, 0
          ) + count_records(
              RVM_EV_AXI_READ, a, 0
          ) != 0)
        continue;
      unmatched++;
      if (unmatched <= 5)
        fail($sformatf(
             "DATA without an ECC_DOUBLE, POISON_READ or AXI_READ record of sector %h: %s%s",
             a,
             data_lane_text[i],
             overflow_count != 0 ? $sformatf(
                 " (%0d records dropped at a full queue)", overflow_count
             ) : ""
             ));
    end
    if (unmatched > 5) fail($sformatf("%0d DATA lanes without a record in all", unmatched));
  endfunction

  // ECC records come from the sector's slice with a nonzero syndrome and no warp
  function void check_slice_records();
    foreach (seen_records[i]) begin
      rvm_err_rec_t r = seen_records[i];
      if (r.event_type != RVM_EV_ECC_SINGLE && r.event_type != RVM_EV_ECC_DOUBLE) continue;
      if (r.unit != RVM_UNIT_SLICE || r.warp_valid || r.addr[4:0] != 0 || r.syndrome == 0 ||
          int'(r.index) >= num_slices)
        fail($sformatf(
             "ECC record event %0d unit %0d index %0d warp valid %0d addr %h syndrome %0d",
             r.event_type,
             r.unit,
             r.index,
             r.warp_valid,
             r.addr,
             r.syndrome
             ));
      else if (int'(rvm_slice_of(
              rvm_line_t'(r.addr >> 7), hash_active, slice_bits, set_bits
          )) != int'(r.index))
        fail($sformatf("ECC record of sector %h from slice %0d", r.addr, r.index));
    end
  endfunction

  function void show_records();
    int n[16];
    string s = "";
    foreach (n[i]) n[i] = 0;
    foreach (seen_records[i]) n[seen_records[i].event_type]++;
    foreach (n[i]) if (n[i] != 0) s = {s, $sformatf(" event %0d: %0d", i, n[i])};
    note($sformatf("records read%s, %0d dropped at a full queue", s, overflow_count));
  endfunction

  function void on_reset();
    foreach (sms[i]) sms[i].reset();
    foreach (axis[i]) axis[i].reset();
    apb.reset();
    sb.reset();
    ref_model.reset_traffic(mem);
    write_open.delete();
    knowledge_valid = 0;
  endfunction

  // one cycle: drive before the edge, sample after inputs settle
  function void drive();
    if (reset_request > 0) begin
      if (!in_reset) on_reset();
      in_reset = 1;
      reset_request--;
    end else if (in_reset) begin
      in_reset = 0;
      since_reset = 0;
    end
    rst_n = !in_reset;
    if (in_reset) begin
      foreach (sms[i]) begin
        sms[i].req_valid = 0;
        sms[i].rsp_ready = 0;
      end
      foreach (axis[i]) begin
        axis[i].ar_ready = 0;
        axis[i].aw_ready = 0;
        axis[i].w_ready  = 0;
        axis[i].r_valid  = 0;
        axis[i].b_valid  = 0;
      end
      apb.psel = 0;
      apb.penable = 0;
      return;
    end
    foreach (sms[i]) sms[i].drive(cycle);
    foreach (axis[i]) axis[i].drive(cycle);
    apb.drive();
  endfunction

  function void check_reset_outputs();
    foreach (sms[i]) begin
      if (sms[i].req_ready_in) fail($sformatf("sm%0d sm_req_ready high in reset", i));
      if (sms[i].rsp_valid_in) fail($sformatf("sm%0d sm_rsp_valid high in reset", i));
    end
    foreach (axis[i]) begin
      if (axis[i].aw_valid_in || axis[i].w_valid_in || axis[i].ar_valid_in)
        fail($sformatf("axi%0d valid high in reset", i));
      if (axis[i].r_ready_in || axis[i].b_ready_in)
        fail($sformatf("axi%0d RREADY or BREADY high in reset", i));
    end
    if (apb.pready_in || apb.pslverr_in) fail("apb_pready or apb_pslverr high in reset");
  endfunction

  function void sample (bit irq);
    irq_in = irq;
    if (in_reset) begin
      check_reset_outputs();
      if (irq) fail("irq high in reset");
      cycle++;
      return;
    end
    since_reset++;
    foreach (probe_valid[i]) begin
      if (probe_valid[i]) l1_flits[i/2]++;
      if (probe_valid[i] && probe_flit[i].kind == RVM_RSP_ACK) begin
        last_ack[i/2][probe_flit[i].warp] = cycle;
        acks_seen++;
      end
    end
    foreach (sms[i]) sms[i].sample_request(cycle);
    foreach (sms[i]) sms[i].sample_response(cycle);
    if (since_reset >= 4 && !apb.pready_in) fail("apb_pready low outside reset");
    if (since_reset >= 3) begin
      foreach (axis[i]) axis[i].sample(cycle);
    end else begin
      foreach (axis[i]) begin
        if (axis[i].aw_valid_in || axis[i].w_valid_in || axis[i].ar_valid_in)
          fail($sformatf("axi%0d valid while leaving reset", i));
      end
    end
    apb.sample();
    if (cycle % 64 == 0) sb.watchdog(cycle);
    if (busy() && cycle - sb.last_progress > STALL_CYCLES)
      hang($sformatf("no request accepted or answered for %0d cycles", STALL_CYCLES));
    if (!busy()) sb.last_progress = cycle;
    cycle++;
  endfunction

  function bit busy();
    foreach (sms[i]) if (sms[i].busy()) return 1;
    return sb.pending() != 0;
  endfunction

  // test helpers
  task wait_cycles(int n);
    repeat (n) @(tick);
  endtask

  task wait_idle(int limit = 200000);
    longint unsigned start = cycle;
    while (busy()) begin
      @(tick);
      if (cycle - start > limit) begin
        fail($sformatf(
             "traffic not finished after %0d cycles, %0d requests outstanding", limit, sb.pending()
             ));
        return;
      end
    end
  endtask

  task do_reset(int cycles);
    reset_request = cycles;
    while (reset_request > 0 || in_reset) @(tick);
  endtask

  task apb_access(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                  output logic [31:0] rdata, output bit slverr);
    apb.start(write, addr, data, strb);
    do @(tick); while (!apb.done);
    rdata  = apb.rdata;
    slverr = apb.slverr;
  endtask

  task csr_write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] unused;
    bit err;
    apb_access(1, addr, data, 4'hF, unused, err);
    if (err) fail($sformatf("apb write %h = %h answered with pslverr", addr, data));
  endtask

  task csr_read(logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb_access(0, addr, 0, 4'h0, data, err);
    if (err) fail($sformatf("apb read %h answered with pslverr", addr));
  endtask

  task set_carve(int sm, int ways);
    logic [31:0] pending;
    longint unsigned start = cycle;
    csr_write(CSR_CARVE + 12'(4 * sm), 32'(ways));
    ref_model.carve_written(sm, ways);
    wait_applied(sm);
  endtask

  task wait_applied(int sm);
    logic [31:0] pending;
    longint unsigned start = cycle;
    do begin
      csr_read(CSR_MODE_PENDING, pending);
      if (cycle - start > 20000) begin
        fail($sformatf("carve-out of sm%0d not applied after 20000 cycles", sm));
        break;
      end
    end while (pending[sm]);
    ref_model.mode_applied(sm);
  endtask

  task set_aperture(longint unsigned base_page, longint unsigned limit_page);
    logic [31:0] pending;
    longint unsigned start = cycle;
    csr_write(CSR_APERTURE_BASE, 32'(base_page));
    csr_write(CSR_APERTURE_LIMIT, 32'(limit_page));
    ref_model.aperture_written(base_page, limit_page);
    do begin
      csr_read(CSR_MODE_PENDING, pending);
      if (cycle - start > 20000) begin
        fail("aperture not applied after 20000 cycles");
        break;
      end
    end while (pending != 0);
    foreach (sms[i]) ref_model.mode_applied(i);
  endtask

  // read one record from the queue
  task read_record(output rvm_err_rec_t rec, output bit valid);
    logic [31:0] info, lo, hi;
    csr_read(CSR_ERR_INFO, info);
    rec   = '0;
    valid = info[31];

    // a record arriving after an empty ERR_INFO read would be removed unseen by ERR_ADDR_HI
    if (!valid) return;
    csr_read(CSR_ERR_ADDR_LO, lo);
    csr_read(CSR_ERR_ADDR_HI, hi);
    rec.event_type = rvm_event_e'(info[3:0]);
    rec.unit = rvm_unit_e'(info[5:4]);
    rec.index = info[11:8];
    rec.warp = info[21:16];
    rec.warp_valid = info[22];
    rec.uncontained = info[23];
    rec.addr = {hi[7:0], lo};
    rec.syndrome = hi[15:8];
  endtask

  task drain_records(output rvm_err_rec_t recs[$]);
    rvm_err_rec_t rec;
    bit valid;
    recs.delete();
    for (int i = 0; i < 64; i++) begin
      read_record(rec, valid);
      if (!valid) break;
      recs.push_back(rec);
    end
  endtask

  function void start_prog(int sm, int warp, rvm_tb_prog prog);
    sms[sm].warps[warp].prog = prog;
  endfunction

  function void end_progs();
    foreach (sms[s]) foreach (sms[s].warps[w]) sms[s].warps[w].prog = null;
  endfunction

  function void set_backpressure(int unsigned gap_pct, int unsigned rsp_ready_pct,
                                 int unsigned axi_ready_pct);
    foreach (sms[i]) begin
      sms[i].gap_pct = gap_pct;
      sms[i].rsp_ready_pct = rsp_ready_pct;
    end
    foreach (axis[i]) begin
      axis[i].ar_ready_pct = axi_ready_pct;
      axis[i].aw_ready_pct = axi_ready_pct;
      axis[i].w_ready_pct  = axi_ready_pct;
    end
  endfunction

  // run a single request on one warp and wait for its response
  task run_op(int sm, int warp, rvm_tb_op op, int limit = 30000);
    rvm_tb_prog p = new();
    longint unsigned start = cycle;
    p.add(op);
    start_prog(sm, warp, p);
    while (!op.done) begin
      @(tick);
      if (cycle - start > limit) begin
        fail($sformatf("request of sm%0d warp %0d not answered", sm, warp));
        return;
      end
    end
  endtask

  function void expect_lane(rvm_tb_op op, int lane, rvm_err_e err, logic [63:0] data,
                            bit check_data, string what);
    if (!op.done) begin
      fail($sformatf("%s: request not answered", what));
      return;
    end
    if (op.result_err[lane] != err)
      fail($sformatf("%s: lane %0d err %0d, expected %0d", what, lane, op.result_err[lane], err));
    else if (check_data && op.result[lane] != data)
      fail($sformatf("%s: lane %0d data %h, expected %h", what, lane, op.result[lane], data));
  endfunction

  function void trigger();
    ->tick;
  endfunction

  function int checked();
    return sb.checked_requests;
  endfunction

  task finish_test(int min_checked = 1);
    wait_idle();
    if (sb.pending() != 0) fail($sformatf("%0d requests never answered", sb.pending()));
    if (port_fault_pending) fail("the port fault was never applied");
    if (sb.checked_requests < min_checked)
      fail($sformatf(
           "only %0d responses checked, at least %0d needed", sb.checked_requests, min_checked));
    $display("checked %0d responses, %0d lanes, %0d DATA lanes on faulted sectors, %0d cycles",
             sb.checked_requests, sb.checked_lanes, sb.data_errors_seen, cycle);
    if (errors == 0) begin
      $display("test-top: %s PASS", test_name);
      $fflush();
      $finish;
    end else begin
      $display("test-top: %s FAIL with %0d errors", test_name, errors);
      $fflush();
      $fatal(1, "test failed");
    end
  endtask
endclass
