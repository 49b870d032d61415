// Read reorder buffer and R channel

module pt_rob
  import pt_pkg::*;
  import pt_ingress_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Slot allocation
  output logic         [ROB_W:0] o_free_slots,
  output rob_ptr_t               o_alloc_ptr,
  output logic                   o_desc_full,
  input  logic                   i_alloc_valid,
  input  burst_lines_t           i_alloc_lines,
  input  rob_burst_t             i_alloc_desc,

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
  localparam int unsigned R_DEPTH = 4;
  localparam int unsigned R_COUNT_W = $clog2(R_DEPTH + 1);
  localparam int unsigned BEATS_PER_HALF = HALF_W / S_DATA_W;

  typedef struct packed {
    logic [S_ID_W-1:0]   id;
    logic [1:0]          resp;
    logic                last;
    logic [S_DATA_W-1:0] data;
  } r_beat_t;

  // Slot accounting
  rob_ptr_t                                    alloc_ptr_r;
  rob_ptr_t                                    free_ptr_r;
  logic       [        ROB_W:0]                free_cnt_r;
  logic       [        ROB_W:0]                release_cnt;
  logic       [        ROB_W:0]                free_cnt_plain;
  logic       [        ROB_W:0]                free_cnt_alloc;

  // Per-slot fill toggles and beat errors
  logic       [  ROB_LINES-1:0][   HALVES-1:0] filled_r;
  logic       [  ROB_LINES-1:0][ QUARTERS-1:0] err_r;

  // Burst queue
  rob_burst_t                                  desc_head;
  logic                                        desc_valid;
  logic                                        desc_pop;

  // Beat engine
  logic                                        cur_valid_r;
  rob_burst_t                                  cur_r;
  page_off_t                                   beat_addr_r;
  rob_ptr_t                                    beat_slot_r;
  logic       [  ROB_LINES-1:0]                beat_onehot_r;
  logic       [  ROB_LINES-1:0]                beat_onehot_nxt;
  logic       [     HALVES-1:0][ROB_LINES-1:0] filled_by_half;
  logic       [  AXI_LEN_W-1:0]                beats_left_r;
  wrap_mask_t                                  cur_wrap;
  logic                                        beat_half;
  logic                                        beat_quarter;
  logic       [      ROB_W-1:0]                beat_index;
  logic                                        beat_last;
  logic       [     HALVES-1:0]                stored;
  logic       [     HALVES-1:0]                arriving;
  logic       [     HALVES-1:0]                present;
  logic                                        releasing;
  logic                                        data_ready;
  logic                                        credit;
  logic                                        issue;
  logic                                        beat_err;
  page_off_t                                   next_addr;
  logic                                        next_cross;
  rob_ptr_t                                    next_slot;
  logic       [WRAP_LINE_W-1:0]                wrap_index;
  logic                                        load_cur;

  // Data stage
  logic                                        d_valid_r;
  logic       [     S_ID_W-1:0]                d_id_r;
  logic       [            1:0]                d_resp_r;
  logic                                        d_last_r;
  logic                                        d_half_r;
  logic                                        d_quarter_r;
  logic                                        d_bypass_r;
  logic                                        d_zero_r;
  half_data_t                                  bypass_data_r;
  logic       [     HALVES-1:0][   HALF_W-1:0] ram_rdata;
  logic       [     HALVES-1:0]                ram_re;
  logic       [     HALVES-1:0]                ram_we;
  half_data_t                                  d_half_data;
  r_beat_t                                     r_in;
  r_beat_t                                     r_out;
  logic       [  R_COUNT_W-1:0]                r_held_r;
  logic                                        r_pop;
  logic                                        r_full;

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

  // Queue bursts in acceptance order
  pt_fifo #(
    .WIDTH($bits(rob_burst_t)),
    .DEPTH(MAX_RD_OUT)
  ) u_desc_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_alloc_valid),
    .i_data (i_alloc_desc),
    .i_pop  (desc_pop),
    .o_data (desc_head),
    .o_valid(desc_valid),
    .o_full (o_desc_full)
  );

  // Check the beat's half. The slot is also kept one-hot, so the fill bits are looked up with an
  // AND-OR instead of a 64-way decode on the issue path, and the lap bit is applied last.
  assign cur_wrap     = wrap_mask(cur_r.len, cur_r.size);
  assign beat_half    = beat_addr_r[OFFSET_W-1];
  assign beat_quarter = beat_addr_r[OFFSET_W-2];
  assign beat_index   = beat_slot_r[ROB_W-1:0];
  assign beat_last    = beats_left_r == '0;
  for (genvar h = 0; h < HALVES; h++) begin : g_present
    for (genvar slot = 0; slot < ROB_LINES; slot++) begin : g_slot
      assign filled_by_half[h][slot] = filled_r[slot][h];
    end
    assign stored[h]   = (|(beat_onehot_r & filled_by_half[h])) != beat_slot_r[ROB_W];
    assign arriving[h] = i_rd_valid && i_rd.slot == beat_index && i_rd.half == 1'(h);
    assign present[h]  = stored[h] || arriving[h];
  end

  // A beat that releases its line also waits for the half it does not read, because that
  // half may still be on its way and would land in the slot's next use
  assign releasing = beat_last || (cur_r.burst == AXI_BURST_INCR && next_cross);
  assign data_ready = present[beat_half] && (!releasing || present[!beat_half]);
  assign credit = r_held_r < R_COUNT_W'(R_DEPTH);
  assign issue = cur_valid_r && credit && (cur_r.err || data_ready);
  assign beat_err     = arriving[beat_half] ? i_rd.err[beat_quarter] :
      err_r[beat_index][{beat_half, beat_quarter}];

  // Read the current beat's half every cycle, issued or not, to keep the enable off the
  // issue decision. The word is used only after an issue.
  assign ram_re = (cur_valid_r && !cur_r.err) ? HALVES'(1) << beat_half : '0;

  // Step to the next beat
  assign next_addr = beat_next(beat_addr_r, cur_r.size, cur_r.burst, cur_wrap);
  assign next_cross = beat_cross(
      beat_addr_r[OFFSET_W-1:0], cur_r.size, cur_r.burst, cur_wrap[WRAP_W-1:OFFSET_W]
  );
  assign wrap_index   = (next_addr[WRAP_W-1:OFFSET_W] - cur_r.addr[WRAP_W-1:OFFSET_W]) &
      cur_wrap[WRAP_W-1:OFFSET_W];

  always_comb begin
    unique case (cur_r.burst)
      AXI_BURST_WRAP: next_slot = cur_r.slot + (ROB_W + 1)'(wrap_index);
      default:        next_slot = beat_slot_r + (ROB_W + 1)'(next_cross);
    endcase
  end

  assign load_cur = !cur_valid_r || (issue && beat_last);
  assign desc_pop = load_cur && desc_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
    end else if (load_cur) begin
      cur_valid_r <= desc_valid;
    end
  end

  always_comb begin
    beat_onehot_nxt = beat_onehot_r;
    if (load_cur) begin
      beat_onehot_nxt = ROB_LINES'(1) << desc_head.slot[ROB_W-1:0];
    end else if (issue) begin
      beat_onehot_nxt = ROB_LINES'(1) << next_slot[ROB_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_cur) begin
      cur_r        <= desc_head;
      beat_addr_r  <= desc_head.addr;
      beat_slot_r  <= desc_head.slot;
      beats_left_r <= desc_head.len;
    end else if (issue) begin
      beat_addr_r  <= next_addr;
      beat_slot_r  <= next_slot;
      beats_left_r <= beats_left_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_onehot_r <= '0;
    end else begin
      beat_onehot_r <= beat_onehot_nxt;
    end
  end

  // Release the lines the burst has left. A wrap can come back to its first line, so it
  // releases its whole window with its last beat.
  always_comb begin
    release_cnt = '0;
    if (issue && !cur_r.err) begin
      if (beat_last) begin
        if (cur_r.burst == AXI_BURST_WRAP) begin
          release_cnt = (ROB_W + 1)'(cur_wrap[WRAP_W-1:OFFSET_W]) + 1'b1;
        end else begin
          release_cnt = (ROB_W + 1)'(1);
        end
      end else if (cur_r.burst == AXI_BURST_INCR) begin
        release_cnt = (ROB_W + 1)'(next_cross);
      end
    end
  end

  // Count free slots. Both sums are formed before the allocation strobe, which is decided late
  // in the splitter, picks one.
  assign free_cnt_plain = free_cnt_r + release_cnt;
  assign free_cnt_alloc = free_cnt_r - (ROB_W + 1)'(i_alloc_lines) + release_cnt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r <= '0;
      free_ptr_r  <= '0;
      free_cnt_r  <= (ROB_W + 1)'(ROB_LINES);
    end else begin
      if (i_alloc_valid) begin
        alloc_ptr_r <= alloc_ptr_r + (ROB_W + 1)'(i_alloc_lines);
      end
      free_ptr_r <= free_ptr_r + release_cnt;
      free_cnt_r <= i_alloc_valid ? free_cnt_alloc : free_cnt_plain;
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

  // Load the beat stage every cycle, so that only d_valid_r waits for the issue decision. The
  // bypass copy takes every arriving half and is used only when it was the issued beat's.
  always_ff @(posedge i_clk) begin
    d_id_r      <= cur_r.id;
    d_resp_r    <= (cur_r.err || beat_err) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    d_last_r    <= beat_last;
    d_half_r    <= beat_half;
    d_quarter_r <= beat_quarter;
    d_bypass_r  <= arriving[beat_half];
    d_zero_r    <= cur_r.err;
    if (i_rd_valid) begin
      bypass_data_r <= i_rd.data;
    end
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
  assign d_half_data = d_bypass_r ? bypass_data_r : ram_rdata[d_half_r];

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

  assign o_rid   = r_out.id;
  assign o_rdata = r_out.data;
  assign o_rresp = r_out.resp;
  assign o_rlast = r_out.last;

  assign o_idle  = !cur_valid_r && !desc_valid && !d_valid_r && !o_rvalid;

`ifndef SYNTHESIS
  logic [  ROB_W:0] used_slots;
  logic [ROB_W-1:0] resp_offset;
  assign used_slots  = alloc_ptr_r - free_ptr_r;
  assign resp_offset = i_rd.slot - free_ptr_r[ROB_W-1:0];

  a_slot_accounting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_cnt_r == (ROB_W + 1)'(ROB_LINES) - used_slots);

  a_alloc_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> (ROB_W + 1)'(i_alloc_lines) <= free_cnt_r);

  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_cnt <= used_slots);

  a_resp_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> (ROB_W + 1)'(resp_offset) < used_slots);

  a_resp_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> filled_r[i_rd.slot][i_rd.half] ==
      (free_ptr_r[ROB_W] ^ (i_rd.slot < free_ptr_r[ROB_W-1:0])));

  a_onehot_matches_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cur_valid_r |-> beat_onehot_r == ROB_LINES'(1) << beat_index);

  a_r_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) d_valid_r |-> !r_full);

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rvalid && !i_rready |=> o_rvalid && $stable(
      {o_rid, o_rdata, o_rresp, o_rlast}
  ));
`endif

endmodule
