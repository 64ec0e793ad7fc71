module rvm_l2_wbuf
  import rvm_pkg::*;
#(
    parameter rvm_cfg_t    CFG       = RVM_CFG_DEFAULT,
    parameter int unsigned ACK_SLOTS = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [RVM_SLICE_W-1:0] slice_id,

    // lookup by the update stage
    input  rvm_line_t                             lookup_line,
    output logic                                  match,
    output logic             [   RVM_L2_WB_W-1:0] match_index,
    output logic                                  match_open,
    output logic             [RVM_LINE_BYTES-1:0] match_mask,
    output rvm_sector_mask_t                      match_poison,
    input  rvm_line_t        [   CFG.l2_ways-1:0] way_line,
    output logic             [   CFG.l2_ways-1:0] way_match,
    output logic                                  match_awaiting,
    output logic                                  free_valid,
    output logic             [   RVM_L2_WB_W-1:0] free_index,

    // command from the update stage
    input logic                                  cmd_valid,
    output logic                                 cmd_applied_alloc,
    output logic             [   RVM_L2_WB_W-1:0] cmd_applied_index,
    input logic                                  cmd_alloc,
    input logic             [   RVM_L2_WB_W-1:0] cmd_index,
    input rvm_line_t                             cmd_line,
    input logic             [RVM_LINE_BYTES-1:0] cmd_line_mask,
    input logic                                  cmd_write_valid,
    input logic             [               1:0] cmd_write_sector,
    input rvm_sector_be_t                        cmd_write_mask,
    input rvm_sector_data_t                      cmd_write_data,
    input logic                                  cmd_write_poison,
    input logic                                  cmd_ack_valid,
    input logic             [      RVM_SM_W-1:0] cmd_ack_src,
    input rvm_warp_t                             cmd_ack_warp,
    input logic                                  cmd_ack_error,
    input logic                                  cmd_atomic,

    // whole line two cycles after its command
    // read of a whole entry for forwarding, the data follows a cycle later
    input  logic                               forward_read,
    input  logic             [RVM_L2_WB_W-1:0] forward_index,
    output rvm_sector_data_t [RVM_SECTORS-1:0] forward_data,
    input  logic                               issue_hold,
    input  logic                               line_valid,
    input  logic             [RVM_L2_WB_W-1:0] line_index,
    input  rvm_sector_mask_t                   line_written,
    input  rvm_sector_data_t [RVM_SECTORS-1:0] line_data,
    input  rvm_sector_mask_t                   line_poison,

    // result of a system-shared atomic that is not written, whose bytes leave the entry
    input logic                   drop_valid,
    input logic [RVM_L2_WB_W-1:0] drop_index,
    input logic [            1:0] drop_sector,

    // memory port
    output logic             wr_req_valid,
    input  logic             wr_req_ready,
    output rvm_mem_wr_req_t  wr_req,
    output logic             wr_data_valid,
    input  logic             wr_data_ready,
    output rvm_mem_wr_data_t wr_data,
    input  logic             wr_rsp_valid,
    input  rvm_mem_wr_rsp_t  wr_rsp,

    // acknowledgments of write-through stores
    output logic                     ack_valid,
    input  logic                     ack_ready,
    output logic      [RVM_SM_W-1:0] ack_dst,
    output rvm_warp_t                ack_warp,
    output rvm_err_e                 ack_status,

    // entries of system-shared atomics, held from the write response until the atomic is answered
    output logic [CFG.l2_wb_entries-1:0] held_done,
    output logic [CFG.l2_wb_entries-1:0] held_failed,
    input  logic                         hold_release,
    input  logic [      RVM_L2_WB_W-1:0] hold_release_index,

    output logic         err_valid,
    output rvm_err_rec_t err,
    output logic         released
);

  localparam int unsigned Entries = CFG.l2_wb_entries;
  localparam int unsigned IndexW = RVM_L2_WB_W;
  localparam int unsigned AckW = $clog2(ACK_SLOTS + 1);
  localparam int unsigned MaxAttempts = 3;
  localparam int unsigned OpenCycles = 16;
  localparam int unsigned AgeW = $clog2(OpenCycles);

  // the entry index crosses the slice at a fixed width
  if (Entries < 2 || Entries > 2 ** IndexW) begin : gen_entries_check
    $error("rvm_l2_wbuf: l2_wb_entries must be from 2 to %0d", 2 ** IndexW);
  end

  typedef enum logic [2:0] {
    WB_FREE,
    WB_OPEN,
    WB_WAIT,
    WB_ACK,
    WB_HELD
  } entry_state_e;

  typedef enum logic [2:0] {
    SEND_IDLE,
    SEND_LOAD,
    SEND_CAPTURE,
    SEND_REQ,
    SEND_DATA
  } send_state_e;

  entry_state_e     [Entries-1:0]                                   state;
  rvm_line_t        [Entries-1:0]                                   line;
  logic             [Entries-1:0][RVM_LINE_BYTES-1:0]               mask;
  rvm_sector_mask_t [Entries-1:0]                                   poison;
  logic             [Entries-1:0]                                   queued;
  logic             [Entries-1:0]                                   mergeable;
  logic             [Entries-1:0][          AgeW-1:0]               age;
  logic             [Entries-1:0]                                   issued_once;
  logic             [Entries-1:0][               1:0]               pending;
  logic             [Entries-1:0][               1:0]               attempts;
  logic             [Entries-1:0][          AckW-1:0]               ack_count;
  logic             [Entries-1:0][          AckW-1:0]               ack_next;
  logic             [Entries-1:0]                                   ack_failed;
  logic             [Entries-1:0]                                   awaiting;
  logic             [Entries-1:0]                                   held;
  rvm_sector_be_t   [Entries-1:0]                                   atomic_bytes;
  logic             [Entries-1:0][     ACK_SLOTS-1:0][RVM_SM_W-1:0] ack_src;
  rvm_warp_t        [Entries-1:0][     ACK_SLOTS-1:0]               ack_warp_slot;
  logic             [Entries-1:0][     ACK_SLOTS-1:0]               ack_error;

  // commands from the update stage are applied a cycle late, which keeps the entry registers off
  // the decision path. The lookups and the free search see a waiting command through a bypass
  logic                                                             q_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_valid <= 1'b0;
    end else begin
      q_valid <= cmd_valid;
    end
  end

  logic                                  q_alloc;
  logic             [        IndexW-1:0] q_index;
  rvm_line_t                             q_line;
  logic             [RVM_LINE_BYTES-1:0] q_line_mask;
  logic                                  q_write_valid;
  logic             [               1:0] q_write_sector;
  rvm_sector_be_t                        q_write_mask;
  logic                                  q_write_poison;
  logic                                  q_ack_valid;
  logic             [      RVM_SM_W-1:0] q_ack_src;
  rvm_warp_t                             q_ack_warp;
  logic                                  q_ack_error;
  logic                                  q_atomic;
  logic             [       Entries-1:0] q_here;
  logic             [RVM_LINE_BYTES-1:0] q_mask;
  rvm_sector_mask_t                      q_poison;
  logic                                  q_lookup_match;
  logic             [   CFG.l2_ways-1:0] q_way_match;
  rvm_sector_be_t                        q_atomic_bytes;

  // the fields take every pass without an enable, because the valid is decided late. They are
  // used only with q_valid
  always_ff @(posedge clk) begin
    q_alloc        <= cmd_alloc;
    q_index        <= cmd_index;
    q_line         <= cmd_line;
    q_line_mask    <= cmd_line_mask;
    q_write_valid  <= cmd_write_valid;
    q_write_sector <= cmd_write_sector;
    q_write_mask   <= cmd_write_mask;
    q_write_poison <= cmd_write_poison;
    q_ack_valid    <= cmd_ack_valid;
    q_ack_src      <= cmd_ack_src;
    q_ack_warp     <= cmd_ack_warp;
    q_ack_error    <= cmd_ack_error;
    q_atomic       <= cmd_atomic;
  end

  assign cmd_applied_alloc = q_valid && q_alloc;
  assign cmd_applied_index = q_index;

  // byte mask and poison of the entry once the waiting command has been applied
  always_comb begin
    q_here = '0;
    if (q_valid) q_here[q_index] = 1'b1;
    q_mask   = q_alloc ? q_line_mask : mask[q_index] | q_line_mask;
    q_poison = q_alloc ? '0 : poison[q_index];
    if (q_write_valid) begin
      q_mask[RVM_SECTOR_BYTES*q_write_sector+:RVM_SECTOR_BYTES] =
          q_mask[RVM_SECTOR_BYTES*q_write_sector+:RVM_SECTOR_BYTES] | q_write_mask;
      if (&q_write_mask) q_poison[q_write_sector] = q_write_poison;
      else if (q_write_poison) q_poison[q_write_sector] = 1'b1;
    end
    // the bytes of the atomic's sector that no store of the entry has written
    q_atomic_bytes = '0;
    for (int s = 0; s < RVM_SECTORS; s++) begin
      q_atomic_bytes = q_atomic_bytes | (q_line_mask[RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES]
          & ~(q_alloc ? '0 : mask[q_index][RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES]));
    end
    q_lookup_match = q_valid && q_alloc && q_line == lookup_line;
    for (int w = 0; w < CFG.l2_ways; w++) begin
      q_way_match[w] = q_valid && q_alloc && q_line == way_line[w];
    end
  end

  // lookup
  logic [AckW-1:0] match_acks;
  logic            match_store;

  always_comb begin
    match       = 1'b0;
    match_index = '0;
    way_match   = '0;
    free_valid  = 1'b0;
    free_index  = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if ((state[e] != WB_FREE && line[e] == lookup_line) || (q_here[e] && q_lookup_match)) begin
        match       = 1'b1;
        match_index = IndexW'(e);
      end
      for (int w = 0; w < CFG.l2_ways; w++) begin
        if ((state[e] != WB_FREE && line[e] == way_line[w]) || (q_here[e] && q_way_match[w])) begin
          way_match[w] = 1'b1;
        end
      end
      if (state[e] == WB_FREE && !(q_here[e] && q_alloc)) begin
        free_valid = 1'b1;
        free_index = IndexW'(e);
      end
    end

    match_mask = q_here[match_index] ? q_mask : mask[match_index];
    match_awaiting = q_here[match_index] && (q_alloc || q_atomic) ? !q_write_valid
                                                                  : awaiting[match_index];
    match_poison = q_here[match_index] ? q_poison : poison[match_index];

    // a store allocation is open to merges until it closes, and the waiting command's slot counts
    if (q_here[match_index] && q_alloc) begin
      match_acks  = AckW'(q_ack_valid);
      match_store = q_write_valid;
    end else begin
      match_acks = ack_count[match_index] + AckW'(q_here[match_index] && q_ack_valid);
      match_store = state[match_index] == WB_OPEN && mergeable[match_index]
          && !queued[match_index] && !issued_once[match_index]
          && !(q_here[match_index] && q_atomic);
    end
    match_open = match_store && match_acks != AckW'(ACK_SLOTS);
  end

  // data, one ram per sector with a read-modify-write path for single-sector merges
  logic                               merge_reading;
  rvm_sector_data_t [RVM_SECTORS-1:0] bank_read;
  logic                               burst_read;
  send_state_e                        send_state;
  logic             [     IndexW-1:0] send_index;

  assign burst_read = send_state == SEND_LOAD && !merge_reading && !forward_read;

  rvm_l2_line_buffer #(
      .ENTRIES(Entries)
  ) u_data (
      .clk          (clk),
      .rst_n        (rst_n),
      .merge_valid  (cmd_valid && cmd_write_valid),
      .merge_index  (cmd_index),
      .merge_sector (cmd_write_sector),
      .merge_mask   (cmd_write_mask),
      .merge_data   (cmd_write_data),
      .merge_reading(merge_reading),
      .line_valid   (line_valid),
      .line_index   (line_index),
      .line_sectors (line_written),
      .line_data    (line_data),
      .read_valid   (forward_read || burst_read),
      .read_index   (forward_read ? forward_index : send_index),
      .read_data    (bank_read)
  );

  assign forward_data = bank_read;

  // burst sender
  logic                                  send_pick_valid;
  logic             [        IndexW-1:0] send_pick;
  rvm_sector_data_t [   RVM_SECTORS-1:0] burst_data;
  logic             [RVM_LINE_BYTES-1:0] burst_mask;
  rvm_sector_mask_t                      burst_poison;
  logic             [               1:0] burst_first;
  logic             [               1:0] burst_last;
  logic             [               1:0] beat;
  rvm_sector_mask_t                      line_sectors;
  logic                                  poison_pending;
  rvm_line_t                             poison_line;
  logic             [               1:0] poison_sector;

  logic             [       Entries-1:0] send_waiting;
  logic             [       Entries-1:0] send_after;

  // closed entries are sent round robin from the one after the last burst, searched by mask as
  // the acknowledgments are, so that the wrap is at the entry count
  always_comb begin
    send_pick_valid = 1'b0;
    send_pick       = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      send_waiting[e] = queued[e] && pending[e] == '0 && !awaiting[e] && !q_here[e];
      if (send_waiting[e]) begin
        send_pick_valid = 1'b1;
        send_pick       = IndexW'(e);
      end
    end
    for (int e = Entries - 1; e >= 0; e--) begin
      if (send_waiting[e] && send_after[e]) send_pick = IndexW'(e);
    end
    for (int s = 0; s < RVM_SECTORS; s++) begin
      line_sectors[s] = |mask[send_index][RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_state <= SEND_IDLE;
      send_index <= '0;
      send_after <= '1;
      beat       <= '0;
    end else begin
      unique case (send_state)
        SEND_IDLE: begin
          if (send_pick_valid && !issue_hold) begin
            send_state <= SEND_LOAD;
            send_index <= send_pick;
            send_after <= {Entries{1'b1}} << send_pick << 1;
          end
        end
        SEND_LOAD: begin
          if (burst_read) send_state <= SEND_CAPTURE;
        end
        SEND_CAPTURE: begin
          send_state <= SEND_REQ;
        end
        SEND_REQ: begin
          beat <= burst_first;
          if (wr_req_valid && wr_req_ready) send_state <= SEND_DATA;
        end
        SEND_DATA: begin
          if (wr_data_ready) begin
            beat <= beat + 1'b1;
            if (beat == burst_last) send_state <= SEND_IDLE;
          end
        end
        default: send_state <= SEND_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (send_state == SEND_CAPTURE) begin
      burst_data   <= bank_read;
      burst_mask   <= mask[send_index];
      burst_poison <= poison[send_index];
      burst_first  <= '0;
      burst_last   <= '0;
      for (int s = RVM_SECTORS - 1; s >= 0; s--) begin
        if (line_sectors[s]) burst_first <= 2'(s);
      end
      for (int s = 0; s < RVM_SECTORS; s++) begin
        if (line_sectors[s]) burst_last <= 2'(s);
      end
    end
  end

  assign wr_req_valid   = send_state == SEND_REQ && !poison_pending;
  assign wr_req.entry   = send_index;
  assign wr_req.line    = line[send_index];
  assign wr_req.first   = burst_first;
  assign wr_req.beats   = burst_last - burst_first;
  assign wr_data_valid  = send_state == SEND_DATA;
  assign wr_data.data   = burst_data[beat];
  assign wr_data.strb   = burst_mask[RVM_SECTOR_BYTES*beat+:RVM_SECTOR_BYTES];
  assign wr_data.poison = burst_poison[beat];
  assign wr_data.last   = beat == burst_last;

  // acknowledgments, entries round robin from the one after the last that sent all of its own
  // The entries after that one are kept as a mask, and the search takes the lowest waiting entry
  // in the mask, else the lowest waiting entry. The wrap is then at the entry count, which need
  // not be a power of two, and no index is added.
  logic               ack_found;
  logic [ IndexW-1:0] ack_index;
  logic [Entries-1:0] ack_waiting;
  logic [Entries-1:0] ack_after;
  logic               ack_last;

  always_comb begin
    ack_found = 1'b0;
    ack_index = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      ack_waiting[e] = state[e] == WB_ACK;
      if (ack_waiting[e]) begin
        ack_found = 1'b1;
        ack_index = IndexW'(e);
      end
    end
    for (int e = Entries - 1; e >= 0; e--) begin
      if (ack_waiting[e] && ack_after[e]) ack_index = IndexW'(e);
    end
  end

  assign ack_last = ack_found && ack_ready && ack_next[ack_index] + 1'b1 == ack_count[ack_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ack_after <= '1;
    else if (ack_last) ack_after <= {Entries{1'b1}} << ack_index << 1;
  end

  assign ack_valid = ack_found;
  assign ack_dst = ack_src[ack_index][ack_next[ack_index][AckW-2:0]];
  assign ack_warp = ack_warp_slot[ack_index][ack_next[ack_index][AckW-2:0]];
  assign ack_status = (ack_failed[ack_index] || ack_error[ack_index][ack_next[ack_index][AckW-2:0]])
      ? RVM_ERR_WRITE : RVM_ERR_NONE;

  // entries
  logic response_error;
  logic response_final;

  assign response_error = wr_rsp_valid && wr_rsp.error;
  assign response_final = wr_rsp_valid
      && (!wr_rsp.error || attempts[wr_rsp.entry] == 2'(MaxAttempts - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= '{default: WB_FREE};
      line          <= '0;
      mask          <= '0;
      poison        <= '0;
      queued        <= '0;
      mergeable     <= '0;
      age           <= '0;
      issued_once   <= '0;
      pending       <= '0;
      attempts      <= '0;
      ack_count     <= '0;
      ack_next      <= '0;
      ack_failed    <= '0;
      awaiting      <= '0;
      held          <= '0;
      ack_src       <= '0;
      ack_warp_slot <= '0;
      ack_error     <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (pending[e] != '0) pending[e] <= pending[e] - 1'b1;
        if (age[e] != '0) age[e] <= age[e] - 1'b1;
        if (state[e] == WB_OPEN && mergeable[e] && !queued[e] && !issued_once[e]
            && (age[e] == '0 || ack_count[e] == AckW'(ACK_SLOTS))) begin
          queued[e] <= 1'b1;
        end
      end

      // an eviction, a failed install or an atomic is queued at once. A store stays open to
      // merges for OpenCycles cycles. The others are awaiting until the result stage writes
      // their line, because the poison of an eviction's read comes with it
      if (q_valid) begin
        pending[q_index] <= 2'd2;
        mask[q_index]    <= q_mask;
        poison[q_index]  <= q_poison;
        if (q_alloc) begin
          queued[q_index]      <= !q_write_valid;
          mergeable[q_index]   <= q_write_valid;
          age[q_index]         <= AgeW'(OpenCycles - 2);
          state[q_index]       <= WB_OPEN;
          line[q_index]        <= q_line;
          issued_once[q_index] <= 1'b0;
          attempts[q_index]    <= '0;
          ack_count[q_index]   <= '0;
          ack_next[q_index]    <= '0;
          ack_failed[q_index]  <= 1'b0;
          awaiting[q_index]    <= !q_write_valid;
          held[q_index]        <= q_atomic;
        end else if (q_atomic) begin
          // a system-shared atomic that merged closes the entry and waits for its result
          queued[q_index]   <= 1'b1;
          awaiting[q_index] <= 1'b1;
          held[q_index]     <= 1'b1;
        end
        if (q_ack_valid) begin
          ack_src[q_index][(q_alloc?'0 : ack_count[q_index][AckW-2:0])] <= q_ack_src;
          ack_warp_slot[q_index][(q_alloc?'0 : ack_count[q_index][AckW-2:0])] <= q_ack_warp;
          ack_error[q_index][(q_alloc?'0 : ack_count[q_index][AckW-2:0])] <= q_ack_error;
          ack_count[q_index] <= (q_alloc ? '0 : ack_count[q_index]) + 1'b1;
        end
      end
      if (line_valid) begin
        poison[line_index]   <= poison[line_index] | line_poison;
        awaiting[line_index] <= 1'b0;
      end
      // the burst then carries only the stores' bytes, or no strobe, and leaves memory's copy of
      // the atomic's words as it was
      if (drop_valid) begin
        mask[drop_index][RVM_SECTOR_BYTES*drop_sector+:RVM_SECTOR_BYTES] <=
            mask[drop_index][RVM_SECTOR_BYTES*drop_sector+:RVM_SECTOR_BYTES]
            & ~atomic_bytes[drop_index];
        awaiting[drop_index] <= 1'b0;
      end
      if (send_state == SEND_IDLE && send_pick_valid && !issue_hold) begin
        queued[send_pick]      <= 1'b0;
        issued_once[send_pick] <= 1'b1;
        state[send_pick]       <= WB_WAIT;
      end
      if (wr_rsp_valid) begin
        attempts[wr_rsp.entry] <= attempts[wr_rsp.entry] + 1'b1;
        if (!response_final) begin
          queued[wr_rsp.entry] <= 1'b1;
        end else begin
          ack_failed[wr_rsp.entry] <= wr_rsp.error;
          if (ack_count[wr_rsp.entry] != '0) state[wr_rsp.entry] <= WB_ACK;
          else if (held[wr_rsp.entry]) state[wr_rsp.entry] <= WB_HELD;
          else state[wr_rsp.entry] <= WB_FREE;
        end
      end
      if (ack_found && ack_ready) begin
        ack_next[ack_index] <= ack_next[ack_index] + 1'b1;
        if (ack_last) state[ack_index] <= held[ack_index] ? WB_HELD : WB_FREE;
      end
      if (hold_release) begin
        state[hold_release_index] <= WB_FREE;
        held[hold_release_index]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (q_valid && q_atomic) atomic_bytes[q_index] <= q_atomic_bytes;
  end

  assign released = (wr_rsp_valid && response_final && ack_count[wr_rsp.entry] == '0
                    && !held[wr_rsp.entry])
      || (ack_last && !held[ack_index])
      || hold_release;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      held_done[e]   = state[e] == WB_HELD;
      held_failed[e] = ack_failed[e];
    end
  end

  // records for write errors and poisoned bursts carry the burst address
  function automatic logic [1:0] first_sector(input logic [RVM_LINE_BYTES-1:0] bytes);
    logic [1:0] first;
    first = '0;
    for (int s = RVM_SECTORS - 1; s >= 0; s--) begin
      if (bytes[RVM_SECTOR_BYTES*s+:RVM_SECTOR_BYTES] != '0) first = 2'(s);
    end
    return first;
  endfunction

  // a poisoned burst leaves its record in the first cycle without a response error, and the
  // next burst waits for it so that no record is overwritten
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_pending <= 1'b0;
    end else if (wr_req_valid && wr_req_ready && burst_poison != '0) begin
      poison_pending <= 1'b1;
    end else if (!response_error) begin
      poison_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_req_valid && wr_req_ready) begin
      poison_line   <= line[send_index];
      poison_sector <= burst_first;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err       <= '0;
    end else begin
      err_valid <= response_error || poison_pending;
      err       <= '0;
      err.unit  <= RVM_UNIT_SLICE;
      err.index <= slice_id;
      if (response_error) begin
        err.addr     <= {line[wr_rsp.entry], first_sector(mask[wr_rsp.entry]), 5'b0};
        err.syndrome <= 8'(attempts[wr_rsp.entry]) + 8'd1;
        if (response_final && ack_count[wr_rsp.entry] == '0 && !held[wr_rsp.entry]) begin
          err.event_type  <= RVM_EV_LOST_WRITE;
          err.uncontained <= 1'b1;
        end else begin
          err.event_type <= RVM_EV_AXI_WRITE;
        end
      end else begin
        err.event_type <= RVM_EV_POISON_WRITE;
        err.addr       <= {poison_line, poison_sector, 5'b0};
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) forward_read |-> !merge_reading)
  else $error("rvm_l2_wbuf: forward read and merge read in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) wr_rsp_valid |-> state[wr_rsp.entry] == WB_WAIT)
  else $error("rvm_l2_wbuf: write response for an entry without a write");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_alloc |-> state[cmd_index] == WB_FREE
                   && !q_here[cmd_index])
  else $error("rvm_l2_wbuf: entry allocated twice");

  // a waiting command meets its entry as it was looked up, and nothing else changes that entry
  // in the cycle it is applied. A merge may meet the close of its entry in its decision cycle
  assert property (@(posedge clk) disable iff (!rst_n) q_valid |-> (q_alloc ? state[q_index] == WB_FREE
                   : state[q_index] == WB_OPEN && mergeable[q_index] && !issued_once[q_index]))
  else $error("rvm_l2_wbuf: entry changed between its lookup and its command");
  assert property (@(posedge clk) disable iff (!rst_n) q_valid |-> !(line_valid && line_index == q_index)
                   && !(wr_rsp_valid && wr_rsp.entry == q_index)
                   && !(hold_release && hold_release_index == q_index)
                   && !(send_state == SEND_IDLE && send_pick_valid && send_pick == q_index))
  else $error("rvm_l2_wbuf: entry updated in the cycle its command is applied");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && q_valid && cmd_index == q_index
                   |-> !cmd_alloc)
  else $error("rvm_l2_wbuf: allocation right behind a command to the same entry");

  // a waiting allocation is found by the lookups of the pass behind and is not free to it
  assert property (@(posedge clk) disable iff (!rst_n) q_valid && q_alloc |->
      !(free_valid && free_index == q_index))
  else $error("rvm_l2_wbuf: entry of a waiting allocation offered as free");
  assert property (@(posedge clk) disable iff (!rst_n) q_valid && q_alloc && q_line == lookup_line
      |-> match && match_index == q_index)
  else $error("rvm_l2_wbuf: waiting allocation missed by the line lookup");
  for (genvar w = 0; w < CFG.l2_ways; w++) begin : gen_way_bypass
    assert property (@(posedge clk) disable iff (!rst_n) q_valid && q_alloc && q_line == way_line[w]
        |-> way_match[w])
    else $error("rvm_l2_wbuf: waiting allocation missed by the victim lookup");
  end
  assert property (@(posedge clk) disable iff (!rst_n) q_valid |=> mask[$past(
      q_index
  )] == $past(
      q_mask
  ) && poison[$past(
      q_index
  )] == $past(
      q_poison
  ) && (queued[$past(
      q_index
  )] || !$past(
      q_alloc && !q_write_valid
  )))
  else $error("rvm_l2_wbuf: bypassed mask or poison differs from the applied entry");

  // merges and the sender
  assert property (@(posedge clk) disable iff (!rst_n) q_valid && !q_alloc |-> !issued_once[q_index]
                   && !(send_state != SEND_IDLE && send_index == q_index))
  else $error("rvm_l2_wbuf: merge into an entry that the sender has taken");
  assert property (@(posedge clk) disable iff (!rst_n) burst_read
                   |-> !(cmd_valid && cmd_write_valid && cmd_index == send_index)
                   && !(q_valid && q_write_valid && q_index == send_index))
  else $error("rvm_l2_wbuf: burst read while a merge of its entry is in the line buffer");
  assert property (@(posedge clk) disable iff (!rst_n) send_state == SEND_REQ || send_state == SEND_DATA
                   |-> burst_mask == mask[send_index] && burst_poison == poison[send_index])
  else $error("rvm_l2_wbuf: entry changed after its burst was captured");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_alloc |-> cmd_atomic
                   != cmd_write_valid)
  else $error("rvm_l2_wbuf: merge that is neither a store nor an atomic");
  assert property (@(posedge clk) disable iff (!rst_n) line_valid && line_written != '1 |-> awaiting[line_index])
  else $error("rvm_l2_wbuf: partial line write to an entry that waits for no atomic");
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> awaiting[drop_index] && held[drop_index]
                   && state[drop_index] == WB_OPEN && !q_here[drop_index]
                   && !(line_valid && line_index == drop_index))
  else $error("rvm_l2_wbuf: atomic's bytes dropped from an entry that waits for no atomic");
  assert property (@(posedge clk) disable iff (!rst_n) q_valid && q_alloc && !q_write_valid && !q_atomic
                   |=> line_valid && line_index == $past(q_index))
  else $error("rvm_l2_wbuf: evicted or failed line not written the cycle after its command");

  // an open entry closes within OpenCycles
  logic [Entries-1:0][AgeW:0] open_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_run <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (state[e] == WB_OPEN && mergeable[e] && !queued[e] && !issued_once[e]) begin
          open_run[e] <= open_run[e] + 1'b1;
        end else begin
          open_run[e] <= '0;
        end
      end
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : gen_open
    assert property (@(posedge clk) disable iff (!rst_n) open_run[e] < (AgeW + 1)'(OpenCycles))
    else $error("rvm_l2_wbuf: entry %0d open past its merge window", e);
  end

  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_alloc |-> match_open && cmd_index == match_index);
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      wr_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n) wr_data_valid && !wr_data_ready |=> wr_data_valid && $stable(
      wr_data
  ));
  assert property (@(posedge clk) disable iff (!rst_n) ack_valid && !ack_ready |=> ack_valid);
  assert property (@(posedge clk) disable iff (!rst_n) hold_release |-> state[hold_release_index] == WB_HELD)
  else $error("rvm_l2_wbuf: release of an entry that is not held");
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_atomic |-> !cmd_write_valid
                   && !cmd_ack_valid);

  // an entry that waits to acknowledge sees at most the slots of every other entry go first
  localparam int unsigned AckBound = (Entries - 1) * ACK_SLOTS;
  int unsigned acks_passed[Entries];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acks_passed <= '{default: 0};
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (state[e] != WB_ACK || (ack_found && ack_index == IndexW'(e))) acks_passed[e] <= 0;
        else if (ack_found && ack_ready) acks_passed[e] <= acks_passed[e] + 1;
      end
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : gen_ack_bound
    assert property (@(posedge clk) disable iff (!rst_n) acks_passed[e] <= AckBound)
    else $error("rvm_l2_wbuf: entry %0d acknowledged after more than the others hold", e);
  end

  // no two entries of one line are outstanding on the port
  for (genvar a = 0; a < Entries; a++) begin : gen_unique
    for (genvar b = a + 1; b < Entries; b++) begin : gen_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          !(state[a] != WB_FREE && state[b] != WB_FREE && line[a] == line[b]))
      else $error("rvm_l2_wbuf: two entries hold one line");
    end
    assert property (@(posedge clk) disable iff (!rst_n)
        q_valid && q_alloc |-> !(state[a] != WB_FREE && line[a] == q_line))
    else $error("rvm_l2_wbuf: a waiting allocation repeats the line of an entry");
  end
`endif

endmodule
