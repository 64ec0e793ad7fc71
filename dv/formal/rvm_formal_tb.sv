module rvm_formal_tb;

  localparam int unsigned Cycles = 200000;
  localparam int unsigned ResetEvery = 400;

  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int unsigned seed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // fifo, depth 4 and 3
  logic       f4_push_valid, f4_pop_ready, f4_pick;
  logic [1:0] f4_push_data;
  logic       f3_push_valid, f3_pop_ready, f3_pick;
  logic [1:0] f3_push_data;

  rvm_fifo_formal #(
      .DEPTH(4)
  ) u_fifo4 (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(f4_push_valid),
      .push_data (f4_push_data),
      .pop_ready (f4_pop_ready),
      .pick      (f4_pick)
  );

  rvm_fifo_formal #(
      .DEPTH(3)
  ) u_fifo3 (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(f3_push_valid),
      .push_data (f3_push_data),
      .pop_ready (f3_pop_ready),
      .pick      (f3_pick)
  );

  // age arbiter, four and three requesters
  logic [3:0]      a4_request;
  logic [3:0][1:0] a4_age;
  logic            a4_advance;
  logic [1:0]      a4_watched;
  logic [2:0]      a3_request;
  logic [2:0][1:0] a3_age;
  logic            a3_advance;
  logic [1:0]      a3_watched;

  rvm_age_arb_formal #(
      .N(4)
  ) u_arb4 (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(a4_request),
      .age    (a4_age),
      .advance(a4_advance),
      .watched(a4_watched)
  );

  rvm_age_arb_formal #(
      .N(3)
  ) u_arb3 (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(a3_request),
      .age    (a3_age),
      .advance(a3_advance),
      .watched(a3_watched)
  );

  // response network 2x4 depth 2, request network 2x2 depth 2 with two slice credits
  logic [1:0]      rsp_send;
  logic            rsp_pick;
  logic [1:0][1:0] rsp_dest;
  logic [3:0]      rsp_release;
  logic            rsp_source;
  logic [1:0]      rsp_watched_dest;
  logic [1:0]      req_send;
  logic [1:0]      req_dest;
  logic [1:0]      req_release;
  logic            req_pick, req_source, req_watched_dest;

  rvm_xbar_net_formal #(
      .NUM_IN     (2),
      .NUM_OUT    (4),
      .DEPTH      (2),
      .OUT_CREDITS(0)
  ) u_rsp_net (
      .clk           (clk),
      .rst_n         (rst_n),
      .send          (rsp_send),
      .send_dest     (rsp_dest),
      .release_credit(rsp_release),
      .pick          (rsp_pick),
      .watched_source(rsp_source),
      .watched_dest  (rsp_watched_dest)
  );

  rvm_xbar_net_formal #(
      .NUM_IN     (2),
      .NUM_OUT    (2),
      .DEPTH      (2),
      .OUT_CREDITS(2)
  ) u_req_net (
      .clk           (clk),
      .rst_n         (rst_n),
      .send          (req_send),
      .send_dest     (req_dest),
      .release_credit(req_release),
      .pick          (req_pick),
      .watched_source(req_source),
      .watched_dest  (req_watched_dest)
  );

  // memory port, four read ids and six sectors
  logic [1:0]      mp_rd_send, mp_wr_send, mp_wd_send;
  logic [1:0][1:0] mp_rd_first, mp_rd_beats, mp_wr_first, mp_wr_beats;
  logic [1:0][2:0] mp_rd_tag;
  logic [1:0][3:0] mp_wr_entry;
  logic            mp_pick, mp_slice;
  logic            mp_ar_accept, mp_aw_accept, mp_w_accept, mp_r_send, mp_b_send;
  logic [1:0]      mp_r_id, mp_r_resp, mp_b_resp;
  logic [1:0]      mp_b_slot;

  rvm_mem_port_formal #(
      .RD_IDS    (4),
      .RD_SECTORS(6)
  ) u_mem_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_send      (mp_rd_send),
      .rd_first     (mp_rd_first),
      .rd_beats     (mp_rd_beats),
      .rd_tag       (mp_rd_tag),
      .wr_send      (mp_wr_send),
      .wr_first     (mp_wr_first),
      .wr_beats     (mp_wr_beats),
      .wr_entry     (mp_wr_entry),
      .wd_send      (mp_wd_send),
      .pick         (mp_pick),
      .watched_slice(mp_slice),
      .ar_accept    (mp_ar_accept),
      .aw_accept    (mp_aw_accept),
      .w_accept     (mp_w_accept),
      .r_send       (mp_r_send),
      .r_id         (mp_r_id),
      .r_resp       (mp_r_resp),
      .b_send       (mp_b_send),
      .b_slot       (mp_b_slot),
      .b_resp       (mp_b_resp)
  );

  // maintenance sequencer, two l1s and two slices
  logic                     mt_start;
  rvm_pkg::rvm_maint_op_e   mt_op;
  rvm_pkg::rvm_line_t       mt_base;
  rvm_pkg::rvm_line_t       mt_limit;
  logic                     mt_hash;
  logic [1:0]               mt_drained;
  logic [1:0]               mt_busy;
  logic [1:0]               mt_error;

  rvm_maint_formal u_maint (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_free  (mt_start),
      .op          (mt_op),
      .range_base  (mt_base),
      .range_limit (mt_limit),
      .hash_request(mt_hash),
      .drained_free(mt_drained),
      .busy_free   (mt_busy),
      .error_free  (mt_error)
  );

  // l1 valid bits of four sets, read in C
  logic [2:0]         lt_carve;
  logic               lt_invalidate;
  logic               lt_read_valid;
  logic [7:0]         lt_read_set;
  logic               lt_compare_valid;
  rvm_pkg::rvm_line_t lt_compare_line;
  logic               lt_move;
  logic               lt_tag_write;
  logic [1:0]         lt_tag_write_way;
  rvm_pkg::rvm_line_t lt_tag_write_tag;
  logic               lt_valid_write;
  logic [3:0][3:0]    lt_valid_data;
  logic               lt_touch;
  logic [1:0]         lt_touch_way;
  logic               lt_touch_last;

  rvm_l1_tags_formal #(
      .SETS(4)
  ) u_l1_tags (
      .clk             (clk),
      .rst_n           (rst_n),
      .carve_ways      (lt_carve),
      .invalidate      (lt_invalidate),
      .read_valid      (lt_read_valid),
      .read_set        (lt_read_set),
      .compare_valid   (lt_compare_valid),
      .compare_line    (lt_compare_line),
      .move            (lt_move),
      .tag_write       (lt_tag_write),
      .tag_write_way   (lt_tag_write_way),
      .tag_write_tag   (lt_tag_write_tag),
      .valid_write     (lt_valid_write),
      .valid_write_data(lt_valid_data),
      .touch           (lt_touch),
      .touch_way       (lt_touch_way),
      .touch_last      (lt_touch_last)
  );

  // stimulus, drawn after each rising edge
  int unsigned load;
  logic        f4_hold;
  logic        f3_hold;

  task automatic draw();
    // traffic level changes at every reset
    if (cycle % ResetEvery == 0) load = 20 + $urandom % 80;

    f4_push_valid = f4_hold || chance(load);
    f4_push_data  = 2'($urandom);
    f4_pop_ready  = chance(100 - load / 2);
    f4_pick       = chance(10);
    f3_push_valid = f3_hold || chance(load);
    f3_push_data  = 2'($urandom);
    f3_pop_ready  = chance(100 - load / 2);
    f3_pick       = chance(10);

    a4_request    = 4'($urandom) & {4{chance(load)}};
    a4_age        = 8'($urandom);
    a4_advance    = chance(80);
    a3_request    = 3'($urandom) | 3'(chance(load));
    a3_age        = 6'($urandom) & {6{chance(50)}};
    a3_advance    = chance(80);

    rsp_send      = {chance(load), chance(load)};
    rsp_dest      = 4'($urandom) & {4{chance(50)}};
    rsp_release   = '0;
    rsp_pick      = chance(5);
    req_send      = {chance(load), chance(load)};
    req_dest      = 2'($urandom);
    req_release   = {chance(100 - load / 2), chance(100 - load / 2)};
    req_pick      = chance(5);

    mp_rd_send    = {chance(load), chance(load)};
    mp_rd_first   = 4'($urandom);
    mp_rd_beats   = 4'($urandom);
    mp_rd_tag     = 6'($urandom);
    mp_wr_send    = {chance(load / 2), chance(load / 2)};
    mp_wr_first   = 4'($urandom);
    mp_wr_beats   = 4'($urandom);
    mp_wr_entry   = 8'($urandom) & 8'h33;
    mp_wd_send    = {chance(70), chance(70)};
    mp_pick       = chance(5);
    mp_ar_accept  = chance(70);
    mp_aw_accept  = chance(70);
    mp_w_accept   = chance(70);
    mp_r_send     = chance(70);
    mp_r_id       = 2'($urandom);
    mp_r_resp     = chance(5) ? 2'b10 : 2'b00;
    mp_b_send     = chance(70);
    mp_b_slot     = 2'($urandom);
    mp_b_resp     = 2'b00;

    // the tags take writes only into the cache ways, as H makes them
    if (chance(2)) lt_carve = 3'($urandom % 5);
    lt_invalidate    = chance(3);
    lt_read_valid    = chance(load);
    lt_read_set      = 8'($urandom);
    lt_compare_valid = chance(load);
    lt_compare_line  = 33'($urandom);
    lt_move          = chance(10);
    lt_tag_write     = lt_carve != '0 && chance(20);
    lt_tag_write_way = lt_carve != '0 ? 2'($urandom % lt_carve) : '0;
    lt_tag_write_tag = 33'($urandom);
    lt_valid_write   = chance(40);
    for (int way = 0; way < 4; way++) begin
      lt_valid_data[way] = 3'(way) < lt_carve ? 4'($urandom) : '0;
    end
    lt_touch         = chance(20);
    lt_touch_way     = 2'($urandom);
    lt_touch_last    = chance(20);

    mt_start      = chance(5);
    mt_op         = rvm_pkg::rvm_maint_op_e'($urandom % 4);
    mt_base       = 33'($urandom);
    mt_limit      = 33'($urandom);
    mt_hash       = chance(50);
    mt_drained    = {chance(30), chance(30)};
    mt_busy       = {chance(80), chance(80)};
    mt_error      = {chance(10), chance(10)};
  endtask

  // watched indices are taken while reset is low
  task automatic draw_watch();
    a4_watched       = 2'($urandom);
    a3_watched       = 2'($urandom % 3);
    rsp_source       = 1'($urandom);
    rsp_watched_dest = 2'($urandom);
    req_source       = 1'($urandom);
    req_watched_dest = 1'($urandom);
    mp_slice         = 1'($urandom);
  endtask

  // tagged items that reached the end of their check, so a silent run is caught
  int unsigned fifo_tracked;
  int unsigned rsp_tracked;
  int unsigned req_tracked;
  int unsigned port_tracked;
  int unsigned arb_skips;
  int unsigned maint_done;
  int unsigned valid_forwards;

  task automatic tally();
    if (!rst_n) return;
    if (u_fifo4.tracked && u_fifo4.popped && u_fifo4.ahead == '0) fifo_tracked++;
    if (u_rsp_net.second && u_rsp_net.mark_out[1]) rsp_tracked++;
    if (u_req_net.second && u_req_net.mark_out[1]) req_tracked++;
    if (u_mem_port.tracked && u_mem_port.tagged_rsp && u_mem_port.seen == u_mem_port.tracked_beats)
      port_tracked++;
    if (u_arb4.skipped != '0 && u_arb4.watched_granted) arb_skips++;
    if (u_maint.done) maint_done++;
    if (lt_compare_valid && lt_valid_write && u_l1_tags.set == lt_compare_line[1:0]) valid_forwards++;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle        = 0;
    fifo_tracked = 0;
    rsp_tracked  = 0;
    req_tracked  = 0;
    port_tracked = 0;
    arb_skips    = 0;
    maint_done   = 0;
    valid_forwards = 0;
    lt_carve     = 3'd4;
    load  = 50;
    rst_n = 1'b0;
    f4_hold = 1'b0;
    f3_hold = 1'b0;
    draw_watch();
    draw();
    repeat (Cycles) begin
      tally();
      // a refused push stays up
      f4_hold = f4_push_valid && !u_fifo4.push_ready;
      f3_hold = f3_push_valid && !u_fifo3.push_ready;
      @(posedge clk);
      #1;
      cycle++;
      if (cycle % ResetEvery < 3) begin
        rst_n = 1'b0;
        draw_watch();
      end else begin
        rst_n = 1'b1;
      end
      draw();
    end
    $display("formal-sva: %0d cycles, tagged items completed: fifo %0d, response network %0d, request network %0d, memory port %0d, arbiter waits %0d, maintenance operations %0d, forwarded valid writes %0d",
             Cycles, fifo_tracked, rsp_tracked, req_tracked, port_tracked, arb_skips, maint_done,
             valid_forwards);
    if (fifo_tracked == 0 || rsp_tracked == 0 || req_tracked == 0 || port_tracked == 0 || arb_skips == 0
        || maint_done == 0 || valid_forwards == 0) begin
      $fatal(1, "formal-sva: a tagged check never completed");
    end
    $display("formal-sva: passed");
    $finish;
  end

endmodule
