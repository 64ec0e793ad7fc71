// read burst, write burst and queued write beat
typedef struct packed {
  logic [7:0] id;
  logic [39:0] addr;
  logic [2:0] beats;
  logic [2:0] sent;
  logic [63:0] due;
  logic [1023:0] data;
} axi_read_t;

typedef struct packed {
  logic [7:0]    id;
  logic [39:0]   addr;
  logic [2:0]    beats;
  logic [2:0]    received;
  logic [1023:0] data;
  logic [127:0]  strb;
  logic [3:0]    user;
  logic [63:0]   due;
  logic [63:0]   aw_cycle;
  logic          error;
} axi_write_t;

class rvm_tb_axi;
  rvm_tb_env env;
  int index;
  rvm_tb_rng rng;
  rvm_tb_mem mem;

  int unsigned ar_ready_pct = 80;
  int unsigned aw_ready_pct = 80;
  int unsigned w_ready_pct = 80;
  int unsigned latency = AXI_LATENCY;
  int unsigned latency_random = AXI_LATENCY_RANDOM;
  int unsigned b_latency_min = 10;
  int unsigned b_latency_max = 60;
  int unsigned slverr_ppm;
  int unsigned decerr_ppm;
  int unsigned poison_ppm;
  int unsigned write_err_ppm;
  bit interleave;
  bit snapshot_at_ar;
  bit write_decerr;

  // AWREADY held low while set, and completed write bursts logged in response order
  bit aw_hold;
  bit log_bursts;
  axi_write_t burst_log[$];
  int unsigned aw_bursts;

  // one-shot faults: sector address to 1 slverr, 2 decerr, 3 poison
  int read_fault[longint unsigned];
  int write_fault[longint unsigned];

  // lasting faults on every R beat of a sector: 1 slverr, 2 decerr
  int read_fault_always[longint unsigned];

  // R beats answered with an error or RUSER, per sector address
  int unsigned failed_beats[longint unsigned];

  axi_read_t reads[$];
  axi_write_t aws[$];
  axi_write_t bq[$];
  int active = -1;
  int outstanding_sectors;
  int unsigned read_beats;
  int unsigned write_bursts;
  int unsigned reads_accepted;
  int outstanding_sectors_max;
  int unsigned read_error_beats;
  int unsigned poison_beats;

  bit ar_ready;
  bit aw_ready;
  bit w_ready;
  bit r_valid;
  rvm_axi_r_t r;
  bit b_valid;
  rvm_axi_b_t b;
  axi_write_t b_current;

  bit aw_valid_in;
  rvm_axi_aw_t aw_in;
  bit w_valid_in;
  rvm_axi_w_t w_in;
  bit b_ready_in;
  bit ar_valid_in;
  rvm_axi_ar_t ar_in;
  bit r_ready_in;

  bit prev_aw_wait;
  rvm_axi_aw_t prev_aw;
  bit prev_w_wait;
  rvm_axi_w_t prev_w;
  bit prev_ar_wait;
  rvm_axi_ar_t prev_ar;
  rvm_axi_w_t early_w[$];

  function new(rvm_tb_env env, int index, rvm_tb_mem mem, longint unsigned seed);
    this.env = env;
    this.index = index;
    this.mem = mem;
    rng = new(seed);
    r = '0;
    b = '0;
  endfunction

  function void reset();
    reads.delete();
    aws.delete();
    bq.delete();
    early_w.delete();
    active = -1;
    outstanding_sectors = 0;
    r_valid = 0;
    b_valid = 0;
    prev_aw_wait = 0;
    prev_w_wait = 0;
    prev_ar_wait = 0;
  endfunction

  function bit busy();
    return reads.size() != 0 || aws.size() != 0 || bq.size() != 0;
  endfunction

  function void pick_read(longint unsigned now);
    int eligible[$];
    foreach (reads[i]) begin
      bit first = 1;
      if (reads[i].due > now) continue;
      if (reads[i].sent != 0 && !interleave && i != active) continue;
      for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) first = 0;
      if (first) eligible.push_back(i);
    end
    if (active >= 0 && !interleave) begin
      return;
    end
    if (eligible.size() == 0) begin
      active = -1;
      return;
    end
    active = eligible[rng.below(eligible.size())];
  endfunction

  function void drive(longint unsigned now);
    ar_ready = rng.percent(ar_ready_pct);
    aw_ready = !aw_hold && rng.percent(aw_ready_pct);
    w_ready  = rng.percent(w_ready_pct);

    // read data
    if (!r_valid) begin
      if (interleave || active < 0) pick_read(now);
      if (active >= 0) begin
        axi_read_t rd = reads[active];
        longint unsigned sector_addr = longint'(rd.addr) + 32 * rd.sent;
        int fault = 0;
        r = '0;
        r.id = rd.id;
        r.last = (rd.sent + 1 == rd.beats);
        if (snapshot_at_ar) r.data = rd.data[256*rd.sent+:256];
        else for (int k = 0; k < 32; k++) r.data[8*k+:8] = mem.read(sector_addr + k);
        r.resp = RVM_AXI_OKAY;
        r.user = mem.poisoned(sector_addr);
        if (read_fault.exists(sector_addr)) begin
          fault = read_fault[sector_addr];
          read_fault.delete(sector_addr);
        end else if (read_fault_always.exists(sector_addr)) fault = read_fault_always[sector_addr];
        else if (rng.ppm(slverr_ppm)) fault = 1;
        else if (rng.ppm(decerr_ppm)) fault = 2;
        else if (rng.ppm(poison_ppm)) fault = 3;
        if (fault == 1) r.resp = RVM_AXI_SLVERR;
        if (fault == 2) r.resp = RVM_AXI_DECERR;
        if (fault == 3) r.user = 1;
        if (fault != 0) begin
          r.data = ~r.data ^ {8{32'hDEADBEEF}};
          env.ref_model.note_read_fault(sector_addr, fault, now);
        end
        if (r.user) env.ref_model.note_read_fault(sector_addr, 3, now);
        r_valid = 1;
      end
    end

    // write responses
    if (!b_valid && bq.size() != 0) begin
      int eligible[$];
      foreach (bq[i]) begin
        bit first = 1;
        if (bq[i].due > now) continue;
        for (int j = 0; j < i; j++) if (bq[j].id == bq[i].id) first = 0;
        if (first) eligible.push_back(i);
      end
      if (eligible.size() != 0) begin
        int k = eligible[rng.below(eligible.size())];
        b_current = bq[k];
        bq.delete(k);
        b = '0;
        b.id = b_current.id;
        b.resp = !b_current.error ? RVM_AXI_OKAY : write_decerr ? RVM_AXI_DECERR : RVM_AXI_SLVERR;
        if (log_bursts) burst_log.push_back(b_current);
        if (!b_current.error) commit(b_current);
        else env.ref_model.note_write_fault(longint'(b_current.addr), now);
        b_valid = 1;
      end
    end
  endfunction

  function void commit(axi_write_t wr);
    for (int s = 0; s < int'(wr.beats); s++) begin
      longint unsigned sector_addr = longint'(wr.addr) + 32 * s;
      bit full = &wr.strb[32*s+:32];
      for (int k = 0; k < 32; k++)
      if (wr.strb[32*s+k]) mem.write(sector_addr + k, wr.data[256*s+8*k+:8]);
      if (wr.user[s]) mem.poison[sector_addr] = 1;
      else if (full && mem.poison.exists(sector_addr)) mem.poison.delete(sector_addr);
    end
    env.ref_model.note_memory_write(wr);
  endfunction

  function void check_burst(string channel, logic [39:0] addr, logic [7:0] len, logic [2:0] size,
                            logic [1:0] burst);
    if (len > 3) env.fail($sformatf("axi%0d %s len %0d above 3", index, channel, len));
    if (size != RVM_AXI_SIZE_32B) env.fail($sformatf("axi%0d %s size %0d", index, channel, size));
    if (burst != RVM_AXI_INCR) env.fail($sformatf("axi%0d %s burst %0d", index, channel, burst));
    if (addr[4:0] != 0) env.fail($sformatf("axi%0d %s address %h unaligned", index, channel, addr));
    if (int'(addr[6:5]) + int'(len) > 3)
      env.fail($sformatf("axi%0d %s burst at %h len %0d crosses a line", index, channel, addr, len
               ));
  endfunction

  function void sample (longint unsigned now);
    // stable payload while waiting
    if (prev_ar_wait && (!ar_valid_in || ar_in != prev_ar))
      env.fail($sformatf("axi%0d AR changed before ready", index));
    if (prev_aw_wait && (!aw_valid_in || aw_in != prev_aw))
      env.fail($sformatf("axi%0d AW changed before ready", index));
    if (prev_w_wait && (!w_valid_in || w_in != prev_w))
      env.fail($sformatf("axi%0d W changed before ready", index));
    prev_ar_wait = ar_valid_in && !ar_ready;
    prev_ar = ar_in;
    prev_aw_wait = aw_valid_in && !aw_ready;
    prev_aw = aw_in;
    prev_w_wait = w_valid_in && !w_ready;
    prev_w = w_in;
    if (!r_ready_in || !b_ready_in) env.fail($sformatf("axi%0d RREADY or BREADY low", index));

    // read address
    if (ar_valid_in && ar_ready) begin
      axi_read_t rd;
      check_burst("AR", ar_in.addr, ar_in.len, ar_in.size, ar_in.burst);
      foreach (reads[i])
      if (reads[i].id == ar_in.id)
        env.fail($sformatf("axi%0d ARID %0d reused while outstanding", index, ar_in.id));
      if (ar_in.id >= env.rd_ids)
        env.fail($sformatf("axi%0d ARID %0d out of range", index, ar_in.id));
      rd.id = ar_in.id;
      rd.addr = ar_in.addr;
      rd.beats = 3'(ar_in.len + 1);
      rd.sent = 0;
      rd.due = now + latency + rng.below(latency_random + 1);
      for (int k = 0; k < 128; k++) rd.data[8*k+:8] = mem.read(longint'(ar_in.addr) + k);
      outstanding_sectors += int'(rd.beats);
      if (outstanding_sectors > outstanding_sectors_max)
        outstanding_sectors_max = outstanding_sectors;
      if (outstanding_sectors > int'(env.rd_sectors))
        env.fail($sformatf("axi%0d %0d read sectors outstanding", index, outstanding_sectors));
      reads.push_back(rd);
      reads_accepted++;
      env.note_read_address(longint'(ar_in.addr), now);
    end

    // read data
    if (r_valid && r_ready_in) begin
      read_beats++;
      if (r.resp != RVM_AXI_OKAY) read_error_beats++;
      else if (r.user) poison_beats++;
      if (r.resp != RVM_AXI_OKAY || r.user) begin
        longint unsigned sector_addr = longint'(reads[active].addr) + 32 * reads[active].sent;
        failed_beats[sector_addr] = failed_beats.exists(sector_addr) ?
            failed_beats[sector_addr] + 1 : 1;
      end
      env.note_read_beat(index);
      reads[active].sent++;
      if (reads[active].sent == reads[active].beats) begin
        outstanding_sectors -= int'(reads[active].beats);
        reads.delete(active);
        active = -1;
      end
      r_valid = 0;
    end

    // write address and data
    if (aw_valid_in && aw_ready) begin
      axi_write_t wr;
      int slice;
      check_burst("AW", aw_in.addr, aw_in.len, aw_in.size, aw_in.burst);
      wr = '0;
      wr.id = aw_in.id;
      wr.addr = aw_in.addr;
      wr.beats = 3'(aw_in.len + 1);
      wr.aw_cycle = now;
      aw_bursts++;
      slice = int'(rvm_slice_of(rvm_line_t'(aw_in.addr >> 7), env.hash_active, env.slice_bits,
                                env.set_bits));
      if (aw_in.id[7:5] != 0 || aw_in.id[4] != slice[0])
        env.fail($sformatf("axi%0d AWID %h for slice %0d", index, aw_in.id, slice));
      foreach (aws[i])
      if (aws[i].id == aw_in.id)
        env.fail($sformatf("axi%0d AWID %h reused while outstanding", index, aw_in.id));
      foreach (bq[i])
      if (bq[i].id == aw_in.id)
        env.fail($sformatf("axi%0d AWID %h reused while outstanding", index, aw_in.id));
      if (aws.size() + bq.size() >= int'(env.wr_ids))
        env.fail($sformatf("axi%0d more than %0d writes outstanding", index, env.wr_ids));
      env.open_write(longint'(aw_in.addr) >> 7, index);
      aws.push_back(wr);
      while (early_w.size() != 0 && take_w(early_w[0], now)) void'(early_w.pop_front());
    end
    if (w_valid_in && w_ready) begin
      if (early_w.size() != 0 || !take_w(w_in, now)) early_w.push_back(w_in);
    end

    // write response
    if (b_valid && b_ready_in) begin
      if (!b_current.error) env.close_write(longint'(b_current.addr) >> 7);
      else env.close_write(longint'(b_current.addr) >> 7);
      write_bursts++;
      b_valid = 0;
    end
  endfunction

  // attach a W beat to the oldest address still short of data
  function bit take_w(rvm_axi_w_t beat, longint unsigned now);
    foreach (aws[i]) begin
      if (aws[i].received < aws[i].beats) begin
        int s = int'(aws[i].received);
        aws[i].data[256*s+:256] = beat.data;
        aws[i].strb[32*s+:32] = beat.strb;
        aws[i].user[s] = beat.user;
        env.log_write_beat(longint'(aws[i].addr) + 32 * s, beat.user, beat.strb);
        aws[i].received++;
        if (beat.last != (aws[i].received == aws[i].beats))
          env.fail($sformatf(
                   "axi%0d WLAST %0d on beat %0d of %0d", index, beat.last, s, aws[i].beats));
        if (aws[i].received == aws[i].beats) begin
          axi_write_t wr = aws[i];
          longint unsigned line_addr = longint'(wr.addr) & ~longint'(127);
          wr.due   = now + rng.range(b_latency_min, b_latency_max);
          wr.error = 0;
          if (write_fault.exists(line_addr) && write_fault[line_addr] > 0) begin
            write_fault[line_addr]--;
            wr.error = 1;
          end else if (rng.ppm(write_err_ppm)) wr.error = 1;
          aws.delete(i);
          bq.push_back(wr);
        end
        return 1;
      end
    end
    return 0;
  endfunction
endclass
