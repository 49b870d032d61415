// Read reorder buffer and R channel

module pt_rob
  import pt_pkg::*;
  import pt_ingress_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Slot and burst allocation
  output logic         [ROB_W:0] o_free_slots,
  output rob_ptr_t               o_alloc_ptr,
  output burst_idx_t             o_alloc_burst,
  output logic                   o_desc_full,
  input  logic                   i_alloc_valid,
  input  burst_lines_t           i_alloc_lines,
  input  rob_burst_t             i_alloc_desc,

  // Line request sent: its slot and burst
  input logic                   i_own_valid,
  input logic       [ROB_W-1:0] i_own_slot,
  input burst_idx_t             i_own_burst,

  // Read halves from the response crossbar
  input logic     i_rd_valid,
  // The port field has already routed the half here
  // verilator lint_off UNUSEDSIGNAL
  input rd_resp_t i_rd,
  // verilator lint_on UNUSEDSIGNAL

  // R channel
  output logic                o_rvalid,
  input  logic                i_rready,
  output logic [  S_ID_W-1:0] o_rid,
  output logic [S_DATA_W-1:0] o_rdata,
  output logic [         1:0] o_rresp,
  output logic                o_rlast,

  output logic o_idle
);

  localparam int unsigned HALVES = 2;
  localparam int unsigned QUARTERS = 4;
  localparam int unsigned OWN_HALF = 0;
  localparam int unsigned OTHER_HALF = 1;
  localparam int unsigned BURSTS = MAX_RD_OUT;
  localparam int unsigned R_DEPTH = 4;
  localparam int unsigned R_COUNT_W = $clog2(R_DEPTH + 1);
  localparam int unsigned BEATS_PER_HALF = HALF_W / S_DATA_W;
  localparam int unsigned HALF_COUNT_W = LINES_W + 1;

  typedef struct packed {
    logic [S_ID_W-1:0]   id;
    logic [1:0]          resp;
    logic                last;
    logic [S_DATA_W-1:0] data;
  } r_beat_t;

  // Slot ring
  rob_ptr_t                                          alloc_ptr_r;
  rob_ptr_t                                          free_ptr_r;
  logic         [         ROB_W:0]                   free_cnt_r;
  logic         [       ROB_W-1:0]                   free_index;
  logic                                              reclaim;
  logic         [   ROB_LINES-1:0]                   released_r;
  logic         [   ROB_LINES-1:0]                   release_mask;
  logic                                              rel_valid_r;
  logic         [       ROB_W-1:0]                   rel_slot_r;
  logic         [ WRAP_LINE_W-1:0]                   rel_extra_r;
  logic                                              rel_valid;
  logic         [ WRAP_LINE_W-1:0]                   rel_extra;

  // Per-slot fill toggles, beat errors and owning burst
  logic         [   ROB_LINES-1:0][      HALVES-1:0] filled_r;
  logic         [   ROB_LINES-1:0][    QUARTERS-1:0] err_r;
  burst_idx_t   [   ROB_LINES-1:0]                   owner_r;
  logic                                              own_valid_r;
  logic         [       ROB_W-1:0]                   own_slot_r;
  burst_idx_t                                        own_burst_r;

  // Burst ring and per-burst state
  burst_ptr_t                                        balloc_ptr_r;
  burst_ptr_t                                        bhead_ptr_r;
  burst_idx_t                                        bhead_index;
  burst_ptr_t                                        balloc_nxt;
  burst_ptr_t                                        bhead_nxt;
  logic                                              bfull_r;
  logic                                              breclaim;
  logic                                              new_valid_r;
  burst_idx_t                                        new_index_r;
  rob_burst_t                                        new_desc_r;
  burst_lines_t                                      new_lines_r;
  rob_burst_t   [      BURSTS-1:0]                   desc_r;
  logic         [      BURSTS-1:0]                   live_r;
  logic         [      BURSTS-1:0]                   started_r;
  logic         [      BURSTS-1:0]                   finished_r;
  logic         [      BURSTS-1:0]                   complete_r;
  logic         [      BURSTS-1:0]                   blocked_r;
  logic         [      BURSTS-1:0]                   tail_r;
  burst_idx_t   [      BURSTS-1:0]                   pred_r;
  logic         [      BURSTS-1:0][HALF_COUNT_W-1:0] halves_left_r;
  logic         [      BURSTS-1:0]                   same_id;
  logic         [      BURSTS-1:0]                   new_match;
  burst_idx_t                                        new_pred;
  logic                                              arr_valid_r;
  burst_idx_t                                        arr_burst_r;
  logic         [HALF_COUNT_W-1:0]                   arr_left;

  // Candidates: the oldest burst not started, and the oldest complete one
  logic         [      BURSTS-1:0]                   unstarted;
  logic         [      BURSTS-1:0]                   ready;
  burst_idx_t                                        oldest_index;
  logic                                              oldest_any;
  burst_idx_t                                        ready_index;
  logic                                              ready_any;
  logic                                              oldest_valid_r;
  burst_idx_t                                        oldest_index_r;
  logic                                              old_valid_r;
  burst_idx_t                                        old_index_r;
  rob_burst_t                                        old_desc_r;
  logic                                              ready_valid_r;
  burst_idx_t                                        ready_index_r;
  logic                                              pick_valid_r;
  burst_idx_t                                        pick_index_r;
  rob_burst_t                                        pick_desc_r;
  logic                                              old_half;
  logic                                              old_stored;
  logic                                              old_stored_r;
  logic                                              old_landed_r;
  rob_burst_t                                        oldest_desc;
  logic                                              oldest_half;
  logic                                              old_arriving;
  logic                                              old_ok;
  logic                                              old_cand;
  logic                                              use_old;
  logic                                              old_go;
  logic                                              use_arr;
  logic         [      BURSTS-1:0]                   single_r;
  logic         [      BURSTS-1:0]                   arr_match;
  logic         [      BURSTS-1:0]                   arr_match_r;
  logic         [      BURSTS-1:0]                   arr_ready;
  logic                                              arr_hit;
  rob_burst_t                                        arr_desc;
  burst_idx_t                                        arr_index;
  logic                                              cur_step;
  logic                                              pick_ok;
  logic                                              ld_valid_r;
  burst_idx_t                                        ld_index_r;

  // Beat engine
  logic                                              cur_valid_r;
  burst_idx_t                                        cur_index_r;
  // The second beat's slot and line crossing are taken from the loaded descriptor
  // verilator lint_off UNUSEDSIGNAL
  rob_burst_t                                        cur_r;
  // verilator lint_on UNUSEDSIGNAL
  rob_burst_t                                        load_desc;
  burst_idx_t                                        load_index;
  logic                                              load_any;
  logic                                              load_take;
  page_off_t                                         beat_addr_r;
  rob_ptr_t                                          beat_slot_r;
  logic         [   AXI_LEN_W-1:0]                   beats_left_r;
  wrap_mask_t                                        cur_wrap;
  logic                                              beat_half;
  logic                                              beat_quarter;
  logic         [       ROB_W-1:0]                   beat_index;
  logic                                              beat_last;
  logic         [      HALVES-1:0]                   present;
  logic         [      HALVES-1:0]                   beat_filled_r;
  logic         [      HALVES-1:0]                   fill_next;
  logic         [      HALVES-1:0]                   fill_arr;
  logic         [      HALVES-1:0]                   fill_old;
  logic         [      HALVES-1:0]                   fill_pick;
  logic         [      HALVES-1:0]                   fill_own;
  logic         [      HALVES-1:0]                   fill_load;
  logic                                              releasing;
  logic                                              data_ready;
  logic                                              credit;
  logic                                              issue;
  logic                                              beat_err;
  page_off_t                                         next_addr;
  logic                                              next_cross;
  logic                                              last_r;
  logic                                              cross_r;
  rob_ptr_t                                          next_slot;
  rob_ptr_t                                          next_slot_r;
  rob_ptr_t                                          cur_after;
  logic                                              load_cur;

  // Data stage
  logic                                              d_valid_r;
  logic         [      S_ID_W-1:0]                   d_id_r;
  logic         [             1:0]                   d_resp_r;
  logic                                              d_last_r;
  logic                                              d_half_r;
  logic                                              d_quarter_r;
  logic                                              d_zero_r;
  logic         [      HALVES-1:0][      HALF_W-1:0] ram_rdata;
  logic         [      HALVES-1:0]                   ram_re;
  logic         [      HALVES-1:0]                   ram_we;
  half_data_t                                        d_half_data;
  r_beat_t                                           r_in;
  r_beat_t                                           r_out;
  logic         [   R_COUNT_W-1:0]                   r_held_r;
  logic                                              r_pop;
  logic                                              r_full;

  // Store the halves in two RAMs
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    assign ram_we[h] = i_rd_valid && i_rd.half == 1'(h);

    pt_ram_1r1w #(
      .DEPTH(ROB_LINES),
      .WIDTH(HALF_W)
    ) u_ram (
      .i_clk  (i_clk),
      .i_re   (ram_re[h]),
      .i_raddr(beat_slot_r[ROB_W-1:0]),
      .o_rdata(ram_rdata[h]),
      .i_we   (ram_we[h]),
      .i_waddr(i_rd.slot),
      .i_wdata(i_rd.data)
    );
  end

  // Toggle a half's fill bit once per lap, so slots need no clearing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filled_r <= '0;
    end else if (i_rd_valid) begin
      filled_r[i_rd.slot][i_rd.half] <= !filled_r[i_rd.slot][i_rd.half];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      err_r[i_rd.slot][{i_rd.half, 1'b0}+:BEATS_PER_HALF] <= i_rd.err;
    end
  end

  // Record the burst of every line sent
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_valid_r <= 1'b0;
    end else begin
      own_valid_r <= i_own_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    own_slot_r  <= i_own_slot;
    own_burst_r <= i_own_burst;
    if (own_valid_r) begin
      owner_r[own_slot_r] <= own_burst_r;
    end
  end

  // Count each burst's halves down; look the owner up a cycle after the half arrives
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arr_valid_r <= 1'b0;
    end else begin
      arr_valid_r <= i_rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    arr_burst_r <= owner_r[i_rd.slot];
  end

  assign arr_left      = halves_left_r[arr_burst_r];

  // Take bursts in acceptance order and write them a cycle later
  assign o_alloc_burst = balloc_ptr_r[BURST_IDX_W-1:0];
  assign bhead_index   = bhead_ptr_r[BURST_IDX_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_valid_r <= 1'b0;
    end else begin
      new_valid_r <= i_alloc_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    new_index_r <= o_alloc_burst;
    new_desc_r  <= i_alloc_desc;
    new_lines_r <= i_alloc_lines;
  end

  // Find the newest burst of the same ID still held; the new burst waits for it to start
  always_comb begin
    new_pred = '0;
    for (int unsigned b = 0; b < BURSTS; b++) begin
      same_id[b]   = desc_r[b].id == new_desc_r.id;
      new_match[b] = live_r[b] && tail_r[b] && same_id[b];
      new_pred     = new_pred | (new_match[b] ? BURST_IDX_W'(b) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_valid_r) begin
      desc_r[new_index_r] <= new_desc_r;
      pred_r[new_index_r] <= new_pred;
    end
    for (int unsigned b = 0; b < BURSTS; b++) begin
      if (new_valid_r && new_index_r == BURST_IDX_W'(b)) begin
        halves_left_r[b] <= {new_lines_r, 1'b0};
      end else if (arr_valid_r && arr_burst_r == BURST_IDX_W'(b)) begin
        halves_left_r[b] <= arr_left - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r     <= '0;
      started_r  <= '0;
      finished_r <= '0;
      complete_r <= '0;
      single_r   <= '0;
      blocked_r  <= '0;
      tail_r     <= '0;
    end else begin
      for (int unsigned b = 0; b < BURSTS; b++) begin
        if (new_valid_r && new_index_r == BURST_IDX_W'(b)) begin
          live_r[b]     <= 1'b1;
          started_r[b]  <= 1'b0;
          finished_r[b] <= 1'b0;
          complete_r[b] <= new_lines_r == '0;
          single_r[b]   <= new_lines_r == LINES_W'(1);
          blocked_r[b]  <= |(new_match & ~started_r);
          tail_r[b]     <= 1'b1;
        end else begin
          if (breclaim && bhead_index == BURST_IDX_W'(b)) begin
            live_r[b] <= 1'b0;
          end
          if (load_take && load_index == BURST_IDX_W'(b)) begin
            started_r[b] <= 1'b1;
          end
          if (issue && beat_last && cur_index_r == BURST_IDX_W'(b)) begin
            finished_r[b] <= 1'b1;
          end
          if (arr_valid_r && arr_burst_r == BURST_IDX_W'(b) && arr_left == HALF_COUNT_W'(1)) begin
            complete_r[b] <= 1'b1;
          end
          if (ld_valid_r && pred_r[b] == ld_index_r) begin
            blocked_r[b] <= 1'b0;
          end
          if (new_valid_r && new_match[b]) begin
            tail_r[b] <= 1'b0;
          end
        end
      end
    end
  end

  // Free finished bursts in order. The full flag is registered from the next pointers, because
  // the splitter's start decision reads it.
  assign breclaim   = live_r[bhead_index] && finished_r[bhead_index];
  assign balloc_nxt = balloc_ptr_r + BURST_IDX_W'(i_alloc_valid);
  assign bhead_nxt  = bhead_ptr_r + BURST_IDX_W'(breclaim);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      balloc_ptr_r <= '0;
      bhead_ptr_r  <= '0;
      bfull_r      <= 1'b0;
    end else begin
      balloc_ptr_r <= balloc_nxt;
      bhead_ptr_r  <= bhead_nxt;
      bfull_r      <= balloc_nxt == {!bhead_nxt[BURST_IDX_W], bhead_nxt[BURST_IDX_W-1:0]};
    end
  end

  assign o_desc_full = bfull_r;

  // Pick the candidates from registered state, oldest first from the ring head
  assign unstarted   = live_r & ~started_r;
  assign ready       = unstarted & complete_r & ~blocked_r;

  pt_ingress_pick #(
    .N(BURSTS)
  ) u_oldest (
    .i_bits (unstarted),
    .i_start(bhead_index),
    .o_index(oldest_index),
    .o_any  (oldest_any)
  );

  pt_ingress_pick #(
    .N(BURSTS)
  ) u_ready (
    .i_bits (ready),
    .i_start(bhead_index),
    .o_index(ready_index),
    .o_any  (ready_any)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oldest_valid_r <= 1'b0;
      old_valid_r    <= 1'b0;
      ready_valid_r  <= 1'b0;
      pick_valid_r   <= 1'b0;
    end else begin
      oldest_valid_r <= oldest_any;
      old_valid_r    <= oldest_valid_r;
      ready_valid_r  <= ready_any;
      pick_valid_r   <= ready_valid_r;
    end
  end

  // Register the oldest burst with the state of its first beat's half. The half that arrives
  // in the same cycle is registered apart, because the fill bits show it only a cycle later.
  assign oldest_desc = desc_r[oldest_index_r];
  assign oldest_half = oldest_desc.addr[OFFSET_W-1];

  always_ff @(posedge i_clk) begin
    oldest_index_r <= oldest_index;
    old_index_r <= oldest_index_r;
    old_desc_r <= oldest_desc;
    old_stored_r <= filled_r[oldest_desc.slot[ROB_W-1:0]][oldest_half] != oldest_desc.slot[ROB_W];
    old_landed_r   <= i_rd_valid && i_rd.slot == oldest_desc.slot[ROB_W-1:0] &&
        i_rd.half == oldest_half;
    ready_index_r <= ready_index;
    pick_index_r <= ready_index_r;
    pick_desc_r <= desc_r[ready_index_r];
  end

  // The oldest burst starts once its first beat's half is in; any other burst waits until it
  // is complete, so that it never holds R while a miss of its own is outstanding. The candidate
  // is chosen from registered state, and a half arriving this cycle only decides whether the
  // oldest one loads, to keep the response input off the wide load multiplexer.
  assign old_half = old_desc_r.addr[OFFSET_W-1];
  assign old_arriving = i_rd_valid && i_rd.slot == old_desc_r.slot[ROB_W-1:0] &&
      i_rd.half == old_half;
  assign old_cand = old_valid_r && !started_r[old_index_r];
  assign old_stored = old_stored_r || old_landed_r;
  assign old_ok = old_cand && (old_desc_r.err || old_stored || old_arriving);
  assign old_go = old_cand && (old_desc_r.err || old_stored);
  assign pick_ok = pick_valid_r && !started_r[pick_index_r];
  assign use_old = old_go || !pick_ok;

  // A single-line burst that may start also starts the cycle after a half of its line arrives,
  // so a hit behind a miss of another ID is not held for the complete-burst pick. Slots are
  // unique among bursts not started, so at most one matches. The match is registered to keep
  // the response input off the load multiplexer.
  always_comb begin
    for (int unsigned b = 0; b < BURSTS; b++) begin
      arr_match[b] = i_rd_valid && live_r[b] && !started_r[b] && !blocked_r[b] && single_r[b] &&
          desc_r[b].slot[ROB_W-1:0] == i_rd.slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arr_match_r <= '0;
    end else begin
      arr_match_r <= arr_match;
    end
  end

  assign arr_ready = arr_match_r & ~started_r;

  always_comb begin
    arr_desc  = '0;
    arr_index = '0;
    for (int unsigned b = 0; b < BURSTS; b++) begin
      arr_desc  = arr_desc | (arr_ready[b] ? desc_r[b] : '0);
      arr_index = arr_index | (arr_ready[b] ? BURST_IDX_W'(b) : '0);
    end
  end

  assign arr_hit    = |arr_ready;
  assign use_arr    = arr_hit && !old_go;

  // Take the oldest burst when its first half is in, then a single-line burst whose half is
  // arriving, then the oldest complete burst, and last the oldest burst on its arriving half
  assign load_any   = old_go || arr_hit || pick_ok || old_ok;
  assign load_desc  = use_arr ? arr_desc : (use_old ? old_desc_r : pick_desc_r);
  assign load_index = use_arr ? arr_index : (use_old ? old_index_r : pick_index_r);
  assign load_take  = load_cur && load_any;

  // Unblock the next burst of the same ID a cycle after this one starts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ld_valid_r <= 1'b0;
    end else begin
      ld_valid_r <= load_take;
    end
  end

  always_ff @(posedge i_clk) begin
    ld_index_r <= load_index;
  end

  // Check the beat's halves in the slot, applying the lap bit last. A half is used the cycle
  // after it is written, so the response input stays off the issue path; only the oldest
  // burst's start looks at the arriving half.
  assign cur_wrap     = wrap_mask(cur_r.len, cur_r.size);
  assign beat_half    = beat_addr_r[OFFSET_W-1];
  assign beat_quarter = beat_addr_r[OFFSET_W-2];
  assign beat_index   = beat_slot_r[ROB_W-1:0];
  assign beat_last    = last_r;
  for (genvar h = 0; h < HALVES; h++) begin : g_present
    assign present[h] = beat_filled_r[h] != beat_slot_r[ROB_W];
  end

  // A beat that releases its line also waits for the half it does not read, because that
  // half may still be on its way and would land in the slot's next use
  assign releasing = beat_last || (cur_r.burst == AXI_BURST_INCR && next_cross);
  assign data_ready = present[OWN_HALF] && (!releasing || present[OTHER_HALF]);
  assign credit = r_held_r < R_COUNT_W'(R_DEPTH);
  assign issue = cur_valid_r && credit && (cur_r.err || data_ready);
  assign beat_err = err_r[beat_index][{beat_half, beat_quarter}];

  // Read the current beat's half every cycle, issued or not, to keep the enable off the
  // issue decision. The word is used only after an issue.
  assign ram_re = (cur_valid_r && !cur_r.err) ? HALVES'(1) << beat_half : '0;

  // Step to the next beat; its slot is found one beat ahead, to keep the adders off the issue
  // path
  assign next_addr = beat_next(beat_addr_r, cur_r.size, cur_r.burst, cur_wrap);
  assign next_cross = cross_r;
  assign next_slot = next_slot_r;
  assign cur_after = slot_after(
      cur_r.slot,
      next_slot_r,
      cur_r.addr[WRAP_W-1:OFFSET_W],
      next_addr,
      cur_r.size,
      cur_r.burst,
      cur_wrap
  );
  // Step or load on an issue; the issue decision reaches only the enables
  assign load_cur = !cur_valid_r || (issue && beat_last);
  assign cur_step = cur_valid_r && !beat_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
    end else if (load_cur) begin
      cur_valid_r <= load_any;
    end
  end

  // Decide one beat ahead whether a beat is the burst's last and whether the beat after it lies
  // in another line, to keep both off the issue path
  always_ff @(posedge i_clk) begin
    if (!cur_valid_r || issue) begin
      if (cur_step) begin
        beat_addr_r <= next_addr;
        beat_slot_r <= next_slot;
        next_slot_r <= cur_after;
        beats_left_r <= beats_left_r - 1'b1;
        last_r <= beats_left_r == AXI_LEN_W'(1);
        cross_r <= beat_cross(
            next_addr[OFFSET_W-1:0], cur_r.size, cur_r.burst, cur_wrap[WRAP_W-1:OFFSET_W]
        );
      end else begin
        cur_r        <= load_desc;
        cur_index_r  <= load_index;
        beat_addr_r  <= load_desc.addr;
        beat_slot_r  <= load_desc.slot;
        next_slot_r  <= load_desc.second;
        beats_left_r <= load_desc.len;
        last_r       <= load_desc.len == '0;
        cross_r      <= load_desc.crosses;
      end
    end
  end

  // Keep the fill bits of the beat's slot beside it, read from the slot it steps to, the slot
  // it loads or its own, so the issue decision starts from a register and not from a read of
  // every slot
  function automatic logic [HALVES-1:0] fill_bits(input logic [ROB_W-1:0] slot);
    logic [HALVES-1:0] bits;
    for (int unsigned h = 0; h < HALVES; h++) begin
      bits[h] = filled_r[slot][h] ^ (i_rd_valid && i_rd.slot == slot && i_rd.half == 1'(h));
    end
    return bits;
  endfunction

  // Put the fill bit of the half that a beat reads first, so that the issue decision does not
  // wait for the beat's address
  function automatic logic [HALVES-1:0] own_first(input logic [HALVES-1:0] bits, input logic half);
    return half ? {bits[0], bits[1]} : bits;
  endfunction

  // Read the fill bits of each load candidate apart and let the late load choice pick one at
  // the flop, because the choice waits for the started bits. The reads sit in a process,
  // because a continuous assignment would not follow the fill bits that the function reads.
  always_comb begin
    fill_next = own_first(fill_bits(next_slot[ROB_W-1:0]), next_addr[OFFSET_W-1]);
    fill_arr  = own_first(fill_bits(arr_desc.slot[ROB_W-1:0]), arr_desc.addr[OFFSET_W-1]);
    fill_old  = own_first(fill_bits(old_desc_r.slot[ROB_W-1:0]), old_desc_r.addr[OFFSET_W-1]);
    fill_pick = own_first(fill_bits(pick_desc_r.slot[ROB_W-1:0]), pick_desc_r.addr[OFFSET_W-1]);
    fill_own  = own_first(fill_bits(beat_index), beat_half);
    fill_load = use_arr ? fill_arr : (use_old ? fill_old : fill_pick);
  end

  always_ff @(posedge i_clk) begin
    if (!cur_valid_r || issue) begin
      beat_filled_r <= cur_step ? fill_next : fill_load;
    end else begin
      beat_filled_r <= fill_own;
    end
  end

  // Release the lines the burst has left. A wrap can come back to its first line, so it
  // releases its whole window with its last beat.
  assign rel_valid = issue && !cur_r.err && (beat_last ||
      (cur_r.burst == AXI_BURST_INCR && next_cross));
  assign rel_extra = (beat_last && cur_r.burst == AXI_BURST_WRAP) ?
      cur_wrap[WRAP_W-1:OFFSET_W] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_valid_r <= 1'b0;
    end else begin
      rel_valid_r <= rel_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    rel_slot_r <= (beat_last && cur_r.burst == AXI_BURST_WRAP) ? cur_r.slot[ROB_W-1:0] : beat_index;
    rel_extra_r <= rel_extra;
  end

  // Mark the released slots, then free them from the ring head one a cycle
  always_comb begin
    release_mask = '0;
    for (int unsigned line = 0; line < 4; line++) begin
      if (rel_valid_r && WRAP_LINE_W'(line) <= rel_extra_r) begin
        release_mask[rel_slot_r+ROB_W'(line)] = 1'b1;
      end
    end
  end

  assign free_index = free_ptr_r[ROB_W-1:0];
  assign reclaim    = released_r[free_index];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      released_r <= '0;
    end else begin
      for (int unsigned slot = 0; slot < ROB_LINES; slot++) begin
        if (release_mask[slot]) begin
          released_r[slot] <= 1'b1;
        end else if (reclaim && free_index == ROB_W'(slot)) begin
          released_r[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r <= '0;
      free_ptr_r  <= '0;
      free_cnt_r  <= (ROB_W + 1)'(ROB_LINES);
    end else begin
      if (i_alloc_valid) begin
        alloc_ptr_r <= alloc_ptr_r + (ROB_W + 1)'(i_alloc_lines);
      end
      free_ptr_r <= free_ptr_r + (ROB_W + 1)'(reclaim);
      free_cnt_r <= free_cnt_r + (ROB_W + 1)'(reclaim) -
          (i_alloc_valid ? (ROB_W + 1)'(i_alloc_lines) : '0);
    end
  end

  assign o_free_slots = free_cnt_r;
  assign o_alloc_ptr  = alloc_ptr_r;

  // Hold the beat for the RAM read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= issue;
    end
  end

  // Load the beat stage every cycle, so that only d_valid_r waits for the issue decision
  always_ff @(posedge i_clk) begin
    d_id_r      <= cur_r.id;
    d_resp_r    <= (cur_r.err || beat_err) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    d_last_r    <= beat_last;
    d_half_r    <= beat_half;
    d_quarter_r <= beat_quarter;
    d_zero_r    <= cur_r.err;
  end

  // Count beats between issue and R
  assign r_pop = o_rvalid && i_rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_held_r <= '0;
    end else begin
      r_held_r <= r_held_r + R_COUNT_W'(issue) - R_COUNT_W'(r_pop);
    end
  end

  // Pick the beat's 16 bytes
  assign d_half_data = ram_rdata[d_half_r];

  always_comb begin
    r_in      = '0;
    r_in.id   = d_id_r;
    r_in.resp = d_resp_r;
    r_in.last = d_last_r;
    r_in.data = d_zero_r ? '0 : d_half_data[d_quarter_r*S_DATA_W+:S_DATA_W];
  end

  pt_fifo #(
    .WIDTH($bits(r_beat_t)),
    .DEPTH(R_DEPTH)
  ) u_r_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (d_valid_r),
    .i_data (r_in),
    .i_pop  (r_pop),
    .o_data (r_out),
    .o_valid(o_rvalid),
    .o_full (r_full)
  );

  assign o_rid = r_out.id;
  assign o_rdata = r_out.data;
  assign o_rresp = r_out.resp;
  assign o_rlast = r_out.last;

  assign o_idle  = balloc_ptr_r == bhead_ptr_r && !new_valid_r && !cur_valid_r && !d_valid_r &&
      !o_rvalid;

`ifndef SYNTHESIS
  logic       [   ROB_W:0] used_slots;
  logic       [ ROB_W-1:0] resp_offset;
  logic       [ ROB_W-1:0] rel_offset;
  logic       [BURSTS-1:0] older_same_id;
  burst_idx_t              load_age;
  logic                    r_open_r;
  logic       [S_ID_W-1:0] r_open_id_r;

  assign used_slots  = alloc_ptr_r - free_ptr_r;
  assign resp_offset = i_rd.slot - free_ptr_r[ROB_W-1:0];
  assign rel_offset  = rel_slot_r - free_index;

  // Bursts of the loaded burst's ID that are older and not started
  assign load_age    = load_index - bhead_index;
  always_comb begin
    for (int unsigned b = 0; b < BURSTS; b++) begin
      older_same_id[b] = live_r[b] && !started_r[b] && desc_r[b].id == load_desc.id &&
          BURST_IDX_W'(BURST_IDX_W'(b) - bhead_index) < load_age;
    end
  end

  // Follow the R channel burst by burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_open_r <= 1'b0;
    end else if (r_pop) begin
      r_open_r <= !o_rlast;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_pop) begin
      r_open_id_r <= o_rid;
    end
  end

  a_same_id_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_take |-> older_same_id == '0);

  a_load_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_take |-> live_r[load_index] && !started_r[load_index]);

  a_r_no_interleave :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rvalid && r_open_r |-> o_rid == r_open_id_r);

  a_finish_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && beat_last |-> started_r[cur_index_r] && !finished_r[cur_index_r]);

  a_complete_on_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_take && !use_arr && !use_old |-> complete_r[load_index]);

  a_one_arriving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(arr_match));

  a_half_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arr_valid_r |-> live_r[arr_burst_r] && arr_left != '0);

  a_new_after_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) new_valid_r |-> $onehot0(new_match));

  a_slot_accounting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_cnt_r == (ROB_W + 1)'(ROB_LINES) - used_slots);

  a_alloc_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> (ROB_W + 1)'(i_alloc_lines) <= free_cnt_r);

  a_alloc_burst_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !o_desc_full);

  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (release_mask & released_r) == '0);

  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rel_valid_r |-> (ROB_W + 1)'(rel_offset) < used_slots);

  a_resp_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> (ROB_W + 1)'(resp_offset) < used_slots);

  a_resp_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> filled_r[i_rd.slot][i_rd.half] ==
      (free_ptr_r[ROB_W] ^ (i_rd.slot < free_ptr_r[ROB_W-1:0])));

  logic [WRAP_LINE_W-1:0] wrap_index;
  assign wrap_index = (next_addr[WRAP_W-1:OFFSET_W] - cur_r.addr[WRAP_W-1:OFFSET_W]) &
      cur_wrap[WRAP_W-1:OFFSET_W];

  a_slot_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cur_valid_r |-> next_slot_r == ((cur_r.burst == AXI_BURST_WRAP) ?
      cur_r.slot + (ROB_W + 1)'(wrap_index) : beat_slot_r + (ROB_W + 1)'(cross_r)));

  a_last_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cur_valid_r |-> last_r == (beats_left_r == '0));

  a_cross_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cur_valid_r |-> cross_r == beat_cross(
      beat_addr_r[OFFSET_W-1:0], cur_r.size, cur_r.burst, cur_wrap[WRAP_W-1:OFFSET_W]
  ));

  a_beat_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cur_valid_r |-> beat_filled_r == own_first(
      filled_r[beat_index], beat_half
  ));

  a_old_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      old_valid_r && old_stored |->
      filled_r[old_desc_r.slot[ROB_W-1:0]][old_half] != old_desc_r.slot[ROB_W]);

  a_r_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) d_valid_r |-> !r_full);

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rvalid && !i_rready |=> o_rvalid && $stable(
      {o_rid, o_rdata, o_rresp, o_rlast}
  ));

  // Number each burst among the bursts of its ID; bursts of one ID load in that order, and
  // each gives exactly len + 1 beats, the last one marked
  localparam int unsigned SEQ_W = BURST_IDX_W + 2;

  logic [(1<<S_ID_W)-1:0][SEQ_W-1:0] id_allocs_r;
  logic [(1<<S_ID_W)-1:0][SEQ_W-1:0] id_loads_r;
  logic [     BURSTS-1:0][SEQ_W-1:0] seq_r;
  logic [  AXI_LEN_W-1:0]            beats_r;
  logic [  AXI_LEN_W-1:0]            len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_allocs_r <= '0;
      id_loads_r  <= '0;
    end else begin
      if (i_alloc_valid) begin
        seq_r[o_alloc_burst]         <= id_allocs_r[i_alloc_desc.id];
        id_allocs_r[i_alloc_desc.id] <= id_allocs_r[i_alloc_desc.id] + 1'b1;
      end
      if (load_take) begin
        id_loads_r[load_desc.id] <= id_loads_r[load_desc.id] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_take) begin
      beats_r <= '0;
      len_r   <= load_desc.len;
    end else if (issue) begin
      beats_r <= beats_r + 1'b1;
    end
  end

  a_id_load_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_take |-> id_loads_r[load_desc.id] == seq_r[load_index]);

  a_beat_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> beat_last == (beats_r == len_r));

  // Count the cycles with RREADY high in which a beat whose data is in does not issue; the
  // credit comes back with the first of them
  logic [1:0] stall_r;

  always_ff @(posedge i_clk) begin
    stall_r <= (stall_r + 2'(i_rready && stall_r != 2'd3)) &
        {2{i_rst_n && cur_valid_r && (cur_r.err || data_ready) && !issue}};
  end

  a_ready_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall_r <= 2'd1);
`endif

endmodule
