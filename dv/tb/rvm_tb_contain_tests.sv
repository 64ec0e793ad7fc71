// error containment while stores race the reads of faulty sectors
class rvm_tb_contain_tests extends rvm_tb_suite;
  rvm_tb_feature_tests features;
  int phase_first;
  int unsigned phase_dropped;

  function new(rvm_tb_env env, rvm_tb_feature_tests features);
    super.new(env, env.seed * 13 + 7);
    this.features = features;
  endfunction

  virtual task run_case(string name, output bit found);
    found = 1;
    case (name)
      "store_over_double": store_over_double();
      "partial_over_clean_double": partial_over_clean_double();
      "scrub_single_locks": scrub_single_locks();
      default: found = 0;
    endcase
  endtask

  function rvm_tb_op sector_load(longint unsigned sector);
    rvm_tb_op o = make_req(RVM_OP_LOAD, RVM_SPACE_GLOBAL, 2'd2, RVM_SCOPE_DEV, RVM_POL_NORMAL);
    for (int i = 0; i < 8; i++) set_lane(o, i, sector + 4 * i);
    return o;
  endfunction

  function logic [31:0] sector_lanes(longint unsigned sector);
    return 32'hFF << (8 * ((sector >> 5) & 3));
  endfunction

  // 1 when every lane answered DATA, 0 when none did, a failure otherwise
  function bit all_data(rvm_tb_op ld, string what);
    int n = 0;
    for (int i = 0; i < RVM_LANES; i++)
    if (ld.req.lane_mask[i] && ld.result_err[i] == RVM_ERR_DATA) n++;
    if (!ld.done) env.fail($sformatf("%s: load not answered", what));
    else if (n != 0 && n != $countones(ld.req.lane_mask))
      env.fail($sformatf("%s: %0d of %0d lanes of one sector answered DATA", what, n,
                         $countones(ld.req.lane_mask)));
    return n != 0;
  endfunction

  // Records of one phase. The background collector shares the APB port, so a phase that makes
  // APB accesses of its own drains the queue in its own loop instead.
  task open_phase(bit background);
    phase_first = env.seen_records.size();
    phase_dropped = env.overflow_count;
    if (background) env.start_collector();
  endtask

  // ECC_DOUBLE records are counted per sector, so a record dropped in an exact phase fails it
  task close_phase(string what, bit exact, output int doubles[longint unsigned],
                   output int poison_writes[longint unsigned], output int singles);
    doubles.delete();
    poison_writes.delete();
    singles = 0;
    if (env.collecting) env.stop_collector();
    else begin
      logic [31:0] dropped;
      features.drain_into_seen(200);
      features.drain_into_seen(0);
      env.csr_read(CSR_ERR_OVERFLOW, dropped);
      env.overflow_count += dropped[15:0];
      if (dropped != 0) env.csr_write(CSR_ERR_OVERFLOW, 0);
    end
    if (exact && env.overflow_count != phase_dropped)
      env.fail($sformatf("%s: %0d records dropped, the phase cannot be checked", what,
                         env.overflow_count - phase_dropped));
    for (int i = phase_first; i < env.seen_records.size(); i++) begin
      rvm_err_rec_t r = env.seen_records[i];
      longint unsigned a = longint'(r.addr);
      case (r.event_type)
        RVM_EV_ECC_DOUBLE: doubles[a] = doubles.exists(a) ? doubles[a] + 1 : 1;
        RVM_EV_ECC_SINGLE: singles++;
        RVM_EV_POISON_WRITE: begin
          longint unsigned line = a & ~longint'(127);
          poison_writes[line] = poison_writes.exists(line) ? poison_writes[line] + 1 : 1;
        end
        default:
        env.fail($sformatf("%s: record event %0d addr %h", what, r.event_type, r.addr));
      endcase
      if (r.uncontained) env.fail($sformatf("%s: UNCONTAINED record addr %h", what, r.addr));
    end
  endtask

  function int count_of(int counts[longint unsigned], longint unsigned key);
    return counts.exists(key) ? counts[key] : 0;
  endfunction

  // write back all, with the record queue drained between status reads
  task write_back_all(output int unsigned errors);
    logic [31:0] status;
    longint unsigned start;
    features.maint_command(RVM_MAINT_WB_ALL);
    start = env.cycle;
    do begin
      features.drain_into_seen(0);
      env.csr_read(CSR_MAINT_STATUS, status);
      if (env.cycle - start > 50000) begin
        env.fail("write back all still busy after 50000 cycles");
        break;
      end
    end while (status[MAINT_STATUS_BUSY]);
    if (!status[MAINT_STATUS_DONE]) env.fail($sformatf("MAINT_STATUS %h without DONE", status));
    errors = features.maint_errors(status);
  endtask

  // Bytes of a sector in memory against the tracked stores, bytes never stored against the
  // initial memory image.
  function void check_sector_memory(longint unsigned sector, string what);
    logic [7:0] want[longint unsigned];
    bit late[longint unsigned];
    int bad = 0;
    features.expected_bytes(env.cycle, want, late);
    if (env.mem.poisoned(sector))
      env.fail($sformatf("%s: memory holds sector %h poisoned", what, sector));
    for (longint unsigned a = sector; a < sector + 32; a++) begin
      logic [7:0] expect_value = want.exists(a) ? want[a] : initial_byte(a);
      if (env.mem.read(a) != expect_value) begin
        bad++;
        if (bad <= 2)
          env.fail($sformatf("%s: memory byte %h is %02x, expected %02x", what, a, env.mem.read(a),
                             expect_value));
      end
    end
  endfunction

  // A dirty sector is loaded, and a full-sector store of the same warp follows 0 to 5 cycles
  // behind it. When the load meets a double error its correction reads the sector again and
  // poisons it only if that read is flipped too. A store that reaches the array before the
  // second read can be poisoned with it, a later store clears the poison. The load after the
  // store settles the state: exact data means clean, DATA without a new ECC_DOUBLE record means
  // poisoned, DATA with a new record leaves either. A write back all must then write each sector
  // with the WUSER and records of a state it can be in.
  task store_over_double();
    int trials = 40;
    longint unsigned sectors[$];
    rvm_tb_op race_loads[$];
    rvm_tb_op stores[$];
    rvm_tb_op later_loads[$];
    int gaps[$];
    rvm_err_rec_t recs[$];
    int doubles_race[longint unsigned];
    int doubles_wb[longint unsigned];
    int poison_writes[longint unsigned];
    int singles;
    bit settled[longint unsigned];
    bit poisoned[longint unsigned];
    int unsigned races = 0;
    int unsigned clean_after = 0;
    int unsigned kept_poison = 0;
    int unsigned unsettled = 0;
    int unsigned wrong_writes = 0;
    int unsigned poison_written = 0;
    int unsigned errors;
    if (env.flip_width != 288 || env.flip_double_ppm == 0 || env.flip_single_ppm != 0)
      env.fail("store_over_double needs +rvm_flip_width=288 and double flips only");
    env.set_backpressure(0, 100, 100);
    env.defer_data = 1;
    env.log_writes = 1;

    // one dirty sector per line, no array read
    for (int k = 0; k < trials; k++) begin
      longint unsigned line = features.nth_line_in_slice(40'h00_007C_0000, k % env.num_slices,
                                                         k / env.num_slices);
      sectors.push_back(line + 32 * ((k / env.num_slices) % 4));
      gaps.push_back((k / env.num_sms) % 6);
    end
    for (int s = 0; s < env.num_sms; s++) begin
      rvm_tb_prog p = new();
      for (int k = s; k < trials; k += env.num_sms)
      p.add(features.line_store(sectors[k] & ~longint'(127), sector_lanes(sectors[k]),
                                64'h7100_0000 + 64'(k)));
      env.start_prog(s, 6, p);
    end
    env.wait_idle();
    env.wait_cycles(200);
    env.drain_records(recs);
    if (recs.size() != 0) env.fail($sformatf("%0d records from full-sector stores", recs.size()));

    // load, store behind it, later load after the acknowledgment
    foreach (sectors[k]) begin
      race_loads.push_back(sector_load(sectors[k]));
      stores.push_back(features.line_store(sectors[k] & ~longint'(127), sector_lanes(sectors[k]),
                                           64'h7200_0000 + 64'(k)));
      later_loads.push_back(sector_load(sectors[k]));
    end
    open_phase(1);
    for (int s = 0; s < env.num_sms; s++) begin
      rvm_tb_prog p = new();
      for (int k = s; k < trials; k += env.num_sms) begin
        p.add(race_loads[k]);
        if (gaps[k] != 0) p.add(make_item(ITEM_DELAY, gaps[k]));
        p.add(stores[k]);
        p.add(make_item(ITEM_DRAIN, 0));
        p.add(later_loads[k]);
        p.add(make_item(ITEM_DRAIN, 0));
        p.add(make_item(ITEM_DELAY, 40));
      end
      env.start_prog(s, 6, p);
    end
    env.wait_idle();
    close_phase("loads racing full-sector stores", 1, doubles_race, poison_writes, singles);

    // one record per read that met the error, none for a read of a poisoned sector
    foreach (sectors[k]) begin
      longint unsigned a = sectors[k];
      bit race_data = all_data(race_loads[k], $sformatf("load of %h ahead of the store", a));
      bit later_data = all_data(later_loads[k], $sformatf("load of %h after the store", a));
      int seen = count_of(doubles_race, a);
      races += race_data;
      settled[a]  = !later_data || seen == int'(race_data);
      poisoned[a] = later_data && seen == int'(race_data);
      if (!later_data) clean_after++;
      else if (!settled[a]) unsettled++;
      if (seen == int'(race_data) + int'(later_data)) continue;

      // only the second read of a correction started ahead of the store poisons without a record
      if (race_data && later_data && seen == 1) begin
        kept_poison++;
        continue;
      end
      env.fail($sformatf(
               "sector %h: %0d ECC_DOUBLE records, loads answered DATA %0d before and %0d after the store",
               a,
               seen,
               race_data,
               later_data
               ));
    end
    foreach (doubles_race[a]) begin
      int hits[$] = sectors.find_index(x) with ((x & ~longint'(127)) == (a & ~longint'(127)));
      if (hits.size() == 0) env.fail($sformatf("ECC_DOUBLE record of sector %h outside the test lines", a));
    end
    if (singles != 0) env.fail($sformatf("%0d ECC_SINGLE records with double flips", singles));
    if (poison_writes.num() != 0) env.fail("POISON_WRITE record with no write-back running");
    env.note($sformatf(
             "%0d of %0d loads met a double error ahead of the store, later loads: %0d clean, %0d poisoned, %0d met a new double error",
             races, trials, clean_after, kept_poison, unsettled));
    if (races == 0) env.fail("no load ahead of a store met a double error");

    // write back all: WUSER for a poisoned sector or a new record of the write-back's read
    open_phase(0);
    write_back_all(errors);
    close_phase("write back all", 1, doubles_wb, poison_writes, singles);
    foreach (sectors[k]) begin
      longint unsigned a = sectors[k];
      longint unsigned line = a & ~longint'(127);
      int i = last_write(a, features.maint_start_cycle);
      int fresh = count_of(doubles_wb, a);
      bit user;
      string wrong = "";
      if (i < 0) begin
        env.fail($sformatf("dirty sector %h not written back", a));
        continue;
      end
      user = env.written_user[i];
      poison_written += user;
      if (settled[a] && poisoned[a] && fresh != 0)
        env.fail($sformatf("write-back of poisoned sector %h made a new ECC_DOUBLE record", a));
      if (settled[a] && poisoned[a] && !user) wrong = "poisoned";
      else if (settled[a] && !poisoned[a] && user != (fresh != 0)) wrong = "clean";
      else if (!settled[a] && !user && fresh != 0) wrong = "poisoned or clean";
      else if (count_of(poison_writes, line) != int'(user)) wrong = "any";
      if (wrong != "") begin
        wrong_writes++;
        if (wrong_writes > 5) continue;
        env.fail($sformatf(
                 "sector %h (%s) written back at cycle %0d with WUSER %0d and %0d POISON_WRITE records, %0d ECC_DOUBLE records in the write-back (store accepted at cycle %0d)",
                 a,
                 wrong,
                 env.written_cycle[i],
                 user,
                 count_of(poison_writes, line),
                 fresh,
                 stores[k].accept_cycle
                 ));
        continue;
      end
      if (!user) check_sector_memory(a, "write back all after full-sector stores");
      else if (!env.mem.poisoned(a))
        env.fail($sformatf("memory does not hold poison for sector %h written with WUSER", a));
    end
    foreach (doubles_wb[a]) begin
      int hits[$] = sectors.find_index(x) with ((x & ~longint'(127)) == (a & ~longint'(127)));
      if (hits.size() == 0) env.fail($sformatf("ECC_DOUBLE record of sector %h outside the test lines", a));
    end
    if (wrong_writes > 5)
      env.fail($sformatf("%0d sectors in all written back with the wrong poison mark", wrong_writes));
    if (errors != poison_written)
      env.fail($sformatf("MAINT_STATUS.ERRORS %0d, %0d poisoned write-backs seen", errors,
                         poison_written));
    env.check_data_lanes();
    env.check_slice_records();
  endtask

  // A clean resident sector is hit by a partial store, or by two partial stores to other bytes
  // back to back. When the store's read meets a double error, the clean sector is invalidated
  // (Error containment), so the store is not lost and memory never holds poison over the good
  // copy. A write-back with WUSER needs a new ECC_DOUBLE record of its own read.
  task partial_over_clean_double();
    int trials = 40;
    longint unsigned lines[$];
    longint unsigned sectors[$];
    rvm_tb_op fills[$];
    int doubles_fill[longint unsigned];
    int doubles_store[longint unsigned];
    int doubles_wb[longint unsigned];
    int poison_writes[longint unsigned];
    int singles;
    rvm_tb_op releases[$];
    int unsigned races = 0;
    int unsigned write_errors = 0;
    int unsigned over_good = 0;
    int unsigned poison_expected = 0;
    int unsigned errors;
    if (env.flip_width != 288 || env.flip_double_ppm == 0 || env.flip_single_ppm != 0)
      env.fail("partial_over_clean_double needs +rvm_flip_width=288 and double flips only");
    env.set_backpressure(0, 100, 100);
    env.defer_data = 1;
    env.log_writes = 1;
    for (int k = 0; k < trials; k++) begin
      longint unsigned line = features.nth_line_in_slice(40'h00_007D_0000, k % env.num_slices,
                                                         k / env.num_slices);
      lines.push_back(line);
      sectors.push_back(line + 32 * ((k / env.num_slices) % 4));
    end

    // clean lines from memory
    open_phase(1);
    for (int s = 0; s < env.num_sms; s++) begin
      rvm_tb_prog p = new();
      for (int k = s; k < trials; k += env.num_sms) begin
        rvm_tb_op ld = features.dev_line_load(lines[k]);
        fills.push_back(ld);
        p.add(ld);
        p.add(make_item(ITEM_DELAY, 20));
      end
      env.start_prog(s, 6, p);
    end
    env.wait_idle();
    close_phase("clean lines loaded", 1, doubles_fill, poison_writes, singles);

    // one partial store, or two to other bytes back to back, then a DEV release
    open_phase(1);
    for (int s = 0; s < env.num_sms; s++) begin
      rvm_tb_prog p = new();
      for (int k = s; k < trials; k += env.num_sms) begin
        int first = 8 * int'((sectors[k] >> 5) & 3);
        if ((k / env.num_sms) % 2 == 0) begin
          p.add(features.line_store(lines[k], 32'h6 << first, 64'h7300_0000 + 64'(k)));
        end else begin
          p.add(features.line_store(lines[k], 32'h1 << first, 64'h7400_0000 + 64'(k)));
          p.add(features.line_store(lines[k], 32'h20 << first, 64'h7500_0000 + 64'(k)));
        end
        // the test checks the release status itself, to report all of them in one line
        releases.push_back(make_fence(RVM_SEM_RELEASE, RVM_SCOPE_DEV));
        releases[$].status_write_ok = 1;
        p.add(releases[$]);
        p.add(make_item(ITEM_DRAIN, 0));
        p.add(make_item(ITEM_DELAY, 40));
      end
      env.start_prog(s, 6, p);
    end
    env.wait_idle();
    close_phase("partial stores to clean sectors", 1, doubles_store, poison_writes, singles);
    foreach (releases[k])
    if (releases[k].status != RVM_ERR_NONE) begin
      write_errors++;
      if (write_errors == 1)
        env.fail($sformatf("%s: release answered with status %0d at cycle %0d, no store was to a poisoned sector",
                           releases[k].describe(), releases[k].status, releases[k].done_cycle));
    end
    if (write_errors > 1)
      env.fail($sformatf("%0d of %0d releases after partial stores answered with an error",
                         write_errors, releases.size()));
    foreach (sectors[k])
    if (count_of(doubles_fill, sectors[k]) == 0 && count_of(doubles_store, sectors[k]) != 0)
      races++;
    env.note($sformatf("%0d of %0d partial stores met a double error in a clean resident sector",
                       races, trials));
    if (races == 0) env.fail("no partial store met a double error in a clean sector");
    if (poison_writes.num() != 0) env.fail("POISON_WRITE record with no write-back running");

    // WUSER only with a new record of the write-back's own read, memory good everywhere else
    open_phase(0);
    write_back_all(errors);
    close_phase("write back all", 1, doubles_wb, poison_writes, singles);
    foreach (lines[k]) begin
      int bursts = 0;
      for (int n = 0; n < 4; n++) begin
        longint unsigned a = lines[k] + 32 * n;
        int i = last_write(a, features.maint_start_cycle);
        bit fresh = count_of(doubles_wb, a) != 0;
        if (i >= 0 && env.written_user[i]) begin
          if (!fresh) over_good++;
          if (!fresh && over_good <= 5)
            env.fail($sformatf(
                     "sector %h written back at cycle %0d with WUSER over a good copy: %0d ECC_DOUBLE records of it while clean, none in the write-back",
                     a,
                     env.written_cycle[i],
                     count_of(doubles_fill, a) + count_of(doubles_store, a)
                     ));
          bursts++;
          continue;
        end
        if (fresh && i >= 0)
          env.fail($sformatf("sector %h met a double error in the write-back, written without WUSER", a));
        check_sector_memory(a, "write back all after partial stores");
      end
      poison_expected += bursts != 0;
      if (count_of(poison_writes, lines[k]) != int'(bursts != 0))
        env.fail($sformatf("%0d POISON_WRITE records for line %h, %0d expected",
                           count_of(poison_writes, lines[k]), lines[k], bursts != 0));
    end
    if (over_good > 5)
      env.fail($sformatf("%0d sectors in all written back with WUSER over a good copy", over_good));
    if (errors != poison_expected)
      env.fail($sformatf("MAINT_STATUS.ERRORS %0d, %0d poisoned write-backs expected", errors,
                         poison_expected));
    env.check_data_lanes();
    env.check_slice_records();
  endtask

  // Single errors found by the scrubber in sets 0 and 1 while partial stores to other sectors
  // and lines of those sets keep the sector locks busy. Every record must be counted once, every
  // valid sector of the two sets must be corrected in the pass, a later read must make one
  // request record and no scrub count, and memory must hold every store.
  task scrub_single_locks();
    longint unsigned scrubbed[$];
    longint unsigned busy_lines[$];
    longint unsigned all_lines[$];
    counter_values_t earlier, later;
    longint unsigned scrub_done;
    longint unsigned start;
    int doubles[longint unsigned];
    int poison_writes[longint unsigned];
    int singles;
    int unsigned valid_sectors;
    longint unsigned corrected;
    int writers = 32;
    if (env.flip_width != 288 || env.flip_single_ppm != 1000000 || env.flip_double_ppm != 0)
      env.fail("scrub_single_locks needs +rvm_flip_width=288 and single flips at 1000000 ppm");
    env.set_backpressure(0, 100, 100);
    env.log_writes = 1;

    // set 0: two dirty and two clean lines per slice, set 1: three lines for the lock traffic
    for (int slice = 0; slice < env.num_slices; slice++) begin
      longint unsigned base0 = 40'h00_0080_0000 + 128 * slice;
      longint unsigned base1 = base0 + 256;
      for (int k = 0; k < 4; k++) scrubbed.push_back(set_line(base0, k));
      for (int k = 0; k < 3; k++) busy_lines.push_back(set_line(base1, k));
    end
    all_lines = {scrubbed, busy_lines};
    foreach (scrubbed[k]) begin
      if (k % 4 < 2)
        env.run_op(k % env.num_sms, 5, features.line_store(scrubbed[k], 32'hFFFF_FFFF,
                                                           64'h7600_0000 + 64'(k)));
      else begin
        rvm_tb_op ld = features.dev_line_load(scrubbed[k]);
        env.run_op(k % env.num_sms, 5, ld);
      end
    end
    foreach (busy_lines[k])
    env.run_op(k % env.num_sms, 5, features.line_store(busy_lines[k], 32'hFFFF_FFFF,
                                                       64'h7700_0000 + 64'(k)));
    valid_sectors = 4 * all_lines.size();
    env.wait_idle();
    env.wait_cycles(200);
    features.drain_into_seen(0);
    env.csr_write(CSR_ERR_OVERFLOW, 0);
    env.seen_records.delete();
    env.overflow_count = 0;
    features.read_counters(earlier);

    // one-lane stores of every writer to every sector of the busy lines and of the dirty lines
    open_phase(0);
    for (int g = 0; g < writers; g++) begin
      rvm_tb_prog p = new();
      for (int r = 0; r < 12; r++) begin
        longint unsigned line = (r % 3 == 2) ? scrubbed[(r+g)%2+4*((r/3)%env.num_slices)] :
            busy_lines[(r+g)%busy_lines.size()];
        p.add(features.line_store(line, 32'd1 << g, 64'h7800_0000 + 64'(g << 12) + 64'(r)));
        p.add(make_item(ITEM_DELAY, 30 + (g % 5) * 8));
      end
      env.start_prog(g % env.num_sms, 8 + g / env.num_sms, p);
    end
    env.csr_write(CSR_SCRUB_INTERVAL, 16);

    // the pass goes on until both sets of both slices are done and the stores have finished
    start = env.cycle;
    do begin
      features.drain_into_seen(20);
      features.read_counter(COUNT_SCRUB_CORRECTED, scrub_done);
      if (env.cycle - start > 20000) begin
        env.fail($sformatf("%0d scrub corrections in 20000 cycles, %0d valid sectors in sets 0 and 1",
                           scrub_done - earlier[COUNT_SCRUB_CORRECTED], valid_sectors));
        break;
      end
    end while (scrub_done - earlier[COUNT_SCRUB_CORRECTED] < valid_sectors || env.busy());
    env.csr_write(CSR_SCRUB_INTERVAL, 0);
    env.wait_cycles(200);
    close_phase("scrub under partial stores", 0, doubles, poison_writes, singles);
    features.read_counters(later);
    if (doubles.num() != 0 || poison_writes.num() != 0)
      env.fail("ECC_DOUBLE or POISON_WRITE record with single flips");
    corrected = later[COUNT_ECC_CORRECTED] - earlier[COUNT_ECC_CORRECTED] +
        later[COUNT_SCRUB_CORRECTED] - earlier[COUNT_SCRUB_CORRECTED];
    if (corrected < singles || corrected > singles + env.overflow_count)
      env.fail($sformatf(
               "%0d request and %0d scrub corrections counted, %0d ECC_SINGLE records read and %0d dropped",
               later[COUNT_ECC_CORRECTED] - earlier[COUNT_ECC_CORRECTED],
               later[COUNT_SCRUB_CORRECTED] - earlier[COUNT_SCRUB_CORRECTED],
               singles,
               env.overflow_count
               ));
    if (later[COUNT_SCRUB_UNCORRECTABLE] != earlier[COUNT_SCRUB_UNCORRECTABLE] ||
        later[COUNT_ECC_UNCORRECTABLE] != earlier[COUNT_ECC_UNCORRECTABLE])
      env.fail("uncorrectable counters moved with single flips");
    env.note($sformatf("%0d scrub and %0d request corrections, %0d records",
                       later[COUNT_SCRUB_CORRECTED] - earlier[COUNT_SCRUB_CORRECTED],
                       later[COUNT_ECC_CORRECTED] - earlier[COUNT_ECC_CORRECTED], singles));

    // later reads with the scrubber stopped: one request record per sector read, no scrub count
    earlier = later;
    foreach (all_lines[k]) begin
      for (int n = 0; n < 4; n++) begin
        longint unsigned a = all_lines[k] + 32 * n;
        rvm_tb_op ld = sector_load(a);
        rvm_err_rec_t recs[$];
        env.run_op(n % env.num_sms, 7, ld);
        env.wait_cycles(40);
        env.drain_records(recs);
        if (recs.size() != 1 || recs[0].event_type != RVM_EV_ECC_SINGLE ||
            longint'(recs[0].addr) != a)
          env.fail($sformatf("load of %h at cycle %0d after the scrub made %0d records (first event %0d addr %h), one ECC_SINGLE of the sector expected",
                             a, ld.accept_cycle, recs.size(),
                             recs.size() != 0 ? recs[0].event_type : 0,
                             recs.size() != 0 ? recs[0].addr : 0));
        foreach (recs[i]) env.seen_records.push_back(recs[i]);
      end
    end
    features.read_counters(later);
    if (later[COUNT_SCRUB_CORRECTED] != earlier[COUNT_SCRUB_CORRECTED])
      env.fail($sformatf("%0d scrub corrections counted with the scrubber stopped",
                         later[COUNT_SCRUB_CORRECTED] - earlier[COUNT_SCRUB_CORRECTED]));
    if (later[COUNT_ECC_CORRECTED] - earlier[COUNT_ECC_CORRECTED] != valid_sectors)
      env.fail($sformatf("%0d request corrections counted for %0d sector loads",
                         later[COUNT_ECC_CORRECTED] - earlier[COUNT_ECC_CORRECTED], valid_sectors));

    // no store lost to a correction
    open_phase(0);
    features.maint_run(RVM_MAINT_WB_ALL, 0, "write back all after the scrub");
    close_phase("write back all", 0, doubles, poison_writes, singles);
    void'(features.check_memory(env.cycle, all_lines, "stores beside scrub corrections"));
    foreach (env.written_user[i])
    if (env.written_user[i]) env.fail($sformatf("sector %h written with WUSER", env.written_sector[i]));
    env.check_slice_records();
  endtask
endclass
