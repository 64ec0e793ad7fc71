  // outputs of the port logic, before the planted faults
  logic        planted_axi_aw_valid;
  rvm_axi_aw_t planted_axi_aw;
  logic        planted_axi_w_valid;
  rvm_axi_w_t  planted_axi_w;
  logic        planted_axi_b_ready;
  logic        planted_axi_ar_valid;
  rvm_axi_ar_t planted_axi_ar;
  logic        planted_axi_r_ready;

  // handshakes as the port logic sees them, held back by the w lead fault
  logic        planted_axi_aw_ready;
  logic        planted_axi_w_ready;

  bit fault_aw_held;
  bit fault_w_held;
  bit fault_ar_held;
  bit fault_r_ready;
  bit fault_b_ready;
  bit fault_ar_size;
  bit fault_aw_burst;
  bit fault_ar_id;
  bit fault_aw_id;
  bit fault_w_last_early;
  bit fault_w_last_late;
  bit fault_ar_valid_reset;
  bit fault_ar_budget;
  bit fault_w_ahead;

  function automatic void planted_select();
    fault_aw_held        = planted_name == "axi_aw_held";
    fault_w_held         = planted_name == "axi_w_held";
    fault_ar_held        = planted_name == "axi_ar_held";
    fault_r_ready        = planted_name == "axi_r_ready";
    fault_b_ready        = planted_name == "axi_b_ready";
    fault_ar_size        = planted_name == "axi_ar_size";
    fault_aw_burst       = planted_name == "axi_aw_burst";
    fault_ar_id          = planted_name == "axi_ar_id";
    fault_aw_id          = planted_name == "axi_aw_id";
    fault_w_last_early   = planted_name == "axi_w_last_early";
    fault_w_last_late    = planted_name == "axi_w_last_late";
    fault_ar_valid_reset = planted_name == "axi_ar_valid_reset";
    fault_ar_budget      = planted_name == "axi_ar_budget";
    fault_w_ahead        = planted_name == "axi_w_ahead";
  endfunction

  // port handshakes as the memory sees them
  logic       seen_aw_held;
  logic       seen_w_held;
  logic       seen_ar_held;
  logic [7:0] seen_aw_count;
  logic [7:0] seen_w_bursts;
  logic [2:0] seen_w_beat;
  bit         w_long_pending = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_aw_held  <= 1'b0;
      seen_w_held   <= 1'b0;
      seen_ar_held  <= 1'b0;
      seen_aw_count <= '0;
      seen_w_bursts <= '0;
      seen_w_beat   <= '0;
    end else begin
      seen_aw_held <= axi_aw_valid && !axi_aw_ready;
      seen_w_held  <= axi_w_valid && !axi_w_ready;
      seen_ar_held <= axi_ar_valid && !axi_ar_ready;
      if (axi_aw_valid && axi_aw_ready) seen_aw_count <= seen_aw_count + 1'b1;
      if (axi_w_valid && axi_w_ready) begin
        seen_w_beat <= axi_w.last ? '0 : seen_w_beat + 1'b1;
        if (axi_w.last) seen_w_bursts <= seen_w_bursts + 1'b1;
      end
    end
  end

  // read ids and sectors outstanding as the memory sees them
  localparam int unsigned SeenIds = 1 << RVM_AXI_ID_W;

  logic [SeenIds-1:0]      seen_read_busy;
  logic [SeenIds-1:0][1:0] seen_read_len;
  int unsigned             seen_read_sectors;
  int unsigned             seen_sectors_freed;
  int                      spare_read_id;
  logic                    ar_over_budget;

  assign seen_sectors_freed = axi_r_valid && axi_r_ready && axi_r.last && seen_read_busy[axi_r.id] ?
      int'(seen_read_len[axi_r.id]) + 1 : 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_read_busy    <= '0;
      seen_read_len     <= '0;
      seen_read_sectors <= 0;
    end else begin
      if (seen_sectors_freed != 0) seen_read_busy[axi_r.id] <= 1'b0;
      if (axi_ar_valid && axi_ar_ready) begin
        seen_read_busy[axi_ar.id] <= 1'b1;
        seen_read_len[axi_ar.id]  <= axi_ar.len[1:0];
      end
      seen_read_sectors <= seen_read_sectors - seen_sectors_freed +
          (axi_ar_valid && axi_ar_ready ? int'(axi_ar.len) + 1 : 0);
    end
  end

  always_comb begin
    spare_read_id = -1;
    for (int id = int'(CFG.rd_ids) - 1; id >= 0; id--) begin
      if (!seen_read_busy[id]) spare_read_id = id;
    end
  end

  // A four-sector read is added while the port logic offers none and fewer than four sectors of
  // the budget are left after this cycle's rlast.
  assign ar_over_budget = rst_n && !planted_axi_ar_valid && spare_read_id >= 0 &&
      seen_read_sectors - seen_sectors_freed + 4 > CFG.rd_sectors;

  // The w lead fault starts between bursts, with every aw matched by its w burst and nothing held,
  // then keeps aw and the port logic's w back and sends single-beat w bursts with no strobes
  // until wr_ids + 1 of them lead.
  bit          w_ahead_started = 1'b0;
  int unsigned w_ahead_bursts = 0;
  logic        w_ahead_on;

  assign w_ahead_on = planted_armed && fault_w_ahead && rst_n && (w_ahead_started ||
      (!seen_aw_held && !seen_w_held && seen_w_beat == '0 && seen_aw_count == seen_w_bursts));

  always @(posedge clk) begin
    if (w_ahead_on) w_ahead_started <= 1'b1;
    if (w_ahead_on && axi_w_ready) w_ahead_bursts <= w_ahead_bursts + 1;
  end

  // the first beat of a burst whose aw has been taken, and the last beat of a four-beat burst
  logic w_first_ready;
  logic w_fourth;

  assign w_first_ready = planted_axi_w_valid && !planted_axi_w.last && seen_w_beat == '0 &&
      seen_aw_count != seen_w_bursts;
  assign w_fourth = planted_axi_w_valid && planted_axi_w.last && seen_w_beat == 3'd3;

  always_comb begin
    axi_aw_valid = planted_axi_aw_valid;
    axi_aw       = planted_axi_aw;
    axi_w_valid  = planted_axi_w_valid;
    axi_w        = planted_axi_w;
    axi_b_ready  = planted_axi_b_ready;
    axi_ar_valid = planted_axi_ar_valid;
    axi_ar       = planted_axi_ar;
    axi_r_ready  = planted_axi_r_ready;
    planted_axi_aw_ready = axi_aw_ready && !w_ahead_on;
    planted_axi_w_ready  = axi_w_ready && !w_ahead_on;
    if (planted_armed) begin
      if (fault_aw_held && seen_aw_held) axi_aw.addr[7] = !planted_axi_aw.addr[7];
      if (fault_w_held && seen_w_held) axi_w.data[0] = !planted_axi_w.data[0];
      if (fault_ar_held && seen_ar_held) axi_ar_valid = 1'b0;
      if (fault_r_ready && rst_n) axi_r_ready = 1'b0;
      if (fault_b_ready && rst_n) axi_b_ready = 1'b0;
      if (fault_ar_size && rst_n && planted_axi_ar_valid) axi_ar.size = 3'd4;
      if (fault_aw_burst && rst_n && planted_axi_aw_valid) axi_aw.burst = 2'b00;
      if (fault_ar_id && rst_n && planted_axi_ar_valid) axi_ar.id = RVM_AXI_ID_W'(CFG.rd_ids);
      if (fault_aw_id && rst_n && planted_axi_aw_valid) axi_aw.id[RVM_AXI_ID_W-1] = 1'b1;
      if (fault_w_last_early && w_first_ready) axi_w.last = 1'b1;
      if (fault_w_last_late && w_fourth) axi_w.last = 1'b0;
      if (fault_ar_valid_reset && !rst_n) axi_ar_valid = 1'b1;
      if (fault_ar_budget && ar_over_budget) begin
        axi_ar_valid = 1'b1;
        axi_ar       = '0;
        axi_ar.id    = RVM_AXI_ID_W'(spare_read_id);
        axi_ar.len   = 8'd3;
        axi_ar.size  = RVM_AXI_SIZE_32B;
        axi_ar.burst = RVM_AXI_INCR;
      end
      if (w_ahead_on) begin
        axi_aw_valid = 1'b0;
        axi_w_valid  = 1'b1;
        axi_w        = '0;
        axi_w.last   = 1'b1;
      end
    end
  end

  // the output changed in this cycle, and for the w length faults the beat that ends the burst
  // early is taken, or the fifth beat of the burst is offered, or the w burst that leads by
  // wr_ids + 1 is taken
  assign planted_change = (fault_aw_held && seen_aw_held) || (fault_w_held && seen_w_held) ||
      (fault_ar_held && seen_ar_held) || (fault_r_ready && rst_n) || (fault_b_ready && rst_n) ||
      (rst_n && planted_axi_ar_valid && (fault_ar_size || fault_ar_id)) ||
      (rst_n && planted_axi_aw_valid && (fault_aw_burst || fault_aw_id)) ||
      (fault_ar_valid_reset && !rst_n) || (fault_w_last_early && w_first_ready && axi_w_ready) ||
      (w_long_pending && axi_w_valid) || (fault_ar_budget && ar_over_budget) ||
      (w_ahead_on && w_ahead_bursts == CFG.wr_ids && axi_w_ready);

  // A fault ends once the beat or request it changed has been taken, so that the port keeps its
  // own hold rules.
  always @(posedge clk) begin
    if (planted_armed && planted_change) planted_end <= 1'b1;
    if (planted_armed && fault_w_last_late && w_fourth && axi_w_ready) w_long_pending <= 1'b1;
  end
