// Ingress write gather

module pt_ingress_wr
  import pt_pkg::*;
  import pt_ingress_pkg::*;
#(
  parameter int unsigned PORT_ID = 0
) (
  input logic                i_clk,
  input logic                i_rst_n,
  input logic          [1:0] i_slices_log2,
  input logic                i_mem_ready,
  input logic                i_accept_en,
  input car_bounds_t         i_car,
  input logic                i_car_steady,
  input logic                i_car_live,
  input stash_bounds_t       i_stash,
  input stash_layout_t       i_layout,
  input logic                i_stash_steady,

  // AW and W channels
  input  logic                  i_awvalid,
  output logic                  o_awready,
  input  logic  [   S_ID_W-1:0] i_awid,
  input  logic  [   ADDR_W-1:0] i_awaddr,
  input  logic  [AXI_LEN_W-1:0] i_awlen,
  input  logic  [          2:0] i_awsize,
  input  logic  [          1:0] i_awburst,
  input  part_t                 i_awpart,
  input  logic                  i_awhint,
  input  logic                  i_wvalid,
  output logic                  o_wready,
  input  logic  [ S_DATA_W-1:0] i_wdata,
  input  logic  [ S_STRB_W-1:0] i_wstrb,
  input  logic                  i_wlast,

  // Write tracker
  input  logic                      i_trk_full,
  input  wtrk_idx_t                 i_trk_idx,
  output logic                      o_trk_alloc,
  output logic         [S_ID_W-1:0] o_trk_id,
  output logic                      o_trk_err,
  output logic                      o_trk_wdone,
  output wtrk_idx_t                 o_trk_wdone_idx,
  output burst_lines_t              o_trk_wdone_sent,

  // Line requests
  output logic      o_req_valid,
  input  logic      i_req_take,
  output line_req_t o_req,
  output slice_t    o_req_slice,

  output logic o_idle
);

  localparam int unsigned AW_DEPTH = 2;
  localparam int unsigned QUARTERS = LINE_BYTES / S_STRB_W;
  localparam bit STASH_PORT = PORT_ID >= 1 && PORT_ID <= STASH_PORTS;

  burst_t                          aw_in;
  // A write burst's line count is not used, because the tracker counts the lines sent
  // verilator lint_off UNUSEDSIGNAL
  burst_t                          head;
  // verilator lint_on UNUSEDSIGNAL
  logic                            head_valid;
  logic                            aw_full;
  logic                            aw_push;
  logic                            load_cur;
  logic                            head_checked;

  // Window class of each burst accepted while memory is not ready, or with the stash hint
  logic                            check_push;
  logic                            check_pop;
  logic                            check_valid;
  burst_class_t                    check_class;

  // Burst being gathered
  logic                            cur_valid_r;
  logic          [ADDR_W-1:PAGE_W] cur_page_r;
  logic          [  AXI_LEN_W-1:0] cur_len_r;
  logic          [     SIZE_W-1:0] cur_size_r;
  logic          [    BURST_W-1:0] cur_burst_r;
  part_t                           cur_part_r;
  logic                            cur_err_r;
  logic                            cur_not_ready_r;
  logic                            cur_stash_low_r;
  logic                            cur_stash_high_r;
  stash_layout_t                   cur_layout_r;
  burst_lines_t                    sent_cnt_r;
  page_off_t                       beat_addr_r;
  logic          [  AXI_LEN_W-1:0] beats_left_r;
  wtrk_idx_t                       trk_idx_r;
  logic          [WRAP_LINE_W-1:0] cur_wrap_lines;
  wrap_mask_t                      cur_wrap;
  logic                            beat_last;
  logic                            line_end_r;
  logic                            line_end;
  page_off_t                       next_addr;
  logic                            head_line_end;
  logic                            next_line_end;
  logic                            beat;
  logic                            burst_done;
  lanes_t                          beat_strb;
  line_addr_t                      beat_line;
  req_kind_e                       line_kind;
  part_t                           line_part;
  logic                            line_stash;
  logic                            line_done;
  logic                            line_send;

  // Line being gathered and line waiting to leave
  line_data_t                      gather_data_r;
  line_mask_t                      gather_mask_r;
  line_data_t                      merged_data;
  line_mask_t                      merged_mask;
  logic                            send_valid_r;
  line_req_t                       send_r;
  slice_t                          send_slice_r;

  // Accept AW and decide memory-ready per burst
  assign o_awready = i_accept_en && !aw_full;
  assign aw_push   = i_awvalid && o_awready;

  always_comb begin
    aw_in           = '0;
    aw_in.id        = i_awid;
    aw_in.addr      = i_awaddr;
    aw_in.len       = i_awlen;
    aw_in.size      = i_awsize;
    aw_in.burst     = i_awburst;
    aw_in.part      = i_awpart;
    aw_in.hint      = STASH_PORT && i_awhint;
    aw_in.not_ready = !i_mem_ready;
  end

  pt_fifo #(
    .WIDTH($bits(burst_t)),
    .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (aw_push),
    .i_data (aw_in),
    .i_pop  (load_cur),
    .o_data (head),
    .o_valid(head_valid),
    .o_full (aw_full)
  );

  // Compare a burst accepted while memory is not ready, or with the stash hint, with the CAR
  // and stash windows of its handshake cycle. The stash window is checked for both 2 KiB
  // halves of the page, because a 2 KiB buffer can end in it. The burst starts only once its
  // class is offered, which is the cycle after its handshake unless a window has just changed.
  assign check_push = aw_push && (aw_in.not_ready || aw_in.hint);
  assign check_pop  = load_cur && (head.not_ready || head.hint);

  pt_ingress_class #(
    .STASH(STASH_PORT),
    .DEPTH(AW_DEPTH)
  ) u_class (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_car         (i_car),
    .i_car_steady  (i_car_steady),
    .i_car_live    (i_car_live),
    .i_stash       (i_stash),
    .i_layout      (i_layout),
    .i_stash_steady(i_stash_steady),
    .i_push        (check_push),
    .i_page        (i_awaddr[ADDR_W-1:PAGE_W]),
    .i_pop         (check_pop),
    .o_valid       (check_valid),
    .o_class       (check_class)
  );

  assign head_checked = !(head.not_ready || head.hint) || check_valid;

  // Locate the beat
  assign cur_wrap = wrap_mask(cur_len_r, cur_size_r);
  assign cur_wrap_lines = wrap_lines_m1(cur_len_r, cur_size_r);
  assign beat_last = beats_left_r == '0;
  assign next_addr = beat_next(beat_addr_r, cur_size_r, cur_burst_r, cur_wrap);
  assign line_end = line_end_r;

  // Find whether the next beat ends its line one cycle ahead, to keep WREADY shallow
  assign head_line_end = head.len == '0 || head.burst == AXI_BURST_FIXED || beat_cross(
      head.addr[OFFSET_W-1:0], head.size, head.burst, wrap_lines_m1(head.len, head.size)
  );
  assign next_line_end = beats_left_r == AXI_LEN_W'(1) || cur_burst_r == AXI_BURST_FIXED ||
      beat_cross(
      next_addr[OFFSET_W-1:0], cur_size_r, cur_burst_r, cur_wrap_lines
  );

  assign beat_line = {cur_page_r, beat_addr_r[PAGE_W-1:OFFSET_W]};

  // Take W beats of the head burst; hold only a beat that would end a line while the
  // previous line still waits
  assign o_wready = i_accept_en && cur_valid_r && (cur_err_r || !send_valid_r || !line_end);
  assign beat = i_wvalid && o_wready;

  // Start the next burst and its tracker entry. The last beat always ends a line, so its
  // handshake is decoded without the line-crossing logic.
  assign burst_done = i_wvalid && i_accept_en && cur_valid_r && beat_last &&
      (cur_err_r || !send_valid_r);
  assign load_cur = (!cur_valid_r || burst_done) && head_valid && head_checked && !i_trk_full;

  assign o_trk_alloc = load_cur;
  assign o_trk_id = head.id;
  assign o_trk_err = head.not_ready && !check_class.car;
  assign o_trk_wdone = burst_done;
  assign o_trk_wdone_idx = trk_idx_r;
  assign o_trk_wdone_sent = sent_cnt_r + LINES_W'(line_send);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
    end else if (load_cur) begin
      cur_valid_r <= 1'b1;
    end else if (burst_done) begin
      cur_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_cur) begin
      cur_page_r       <= head.addr[ADDR_W-1:PAGE_W];
      cur_len_r        <= head.len;
      cur_size_r       <= head.size;
      cur_burst_r      <= head.burst;
      cur_part_r       <= head.part;
      cur_err_r        <= head.not_ready && !check_class.car;
      cur_not_ready_r  <= head.not_ready;
      cur_stash_low_r  <= head.hint && check_class.stash_low;
      cur_stash_high_r <= head.hint && check_class.stash_high;
      cur_layout_r     <= check_class.layout;
      trk_idx_r        <= i_trk_idx;
    end
  end

  // Step through the beats. A burst's last beat is never stepped from, so WVALID reaches only
  // the enables.
  always_ff @(posedge i_clk) begin
    if (cur_valid_r && !beat_last) begin
      if (beat) begin
        beat_addr_r  <= next_addr;
        beats_left_r <= beats_left_r - 1'b1;
        line_end_r   <= next_line_end;
      end
    end else if (load_cur) begin
      beat_addr_r  <= head.addr[PAGE_W-1:0];
      beats_left_r <= head.len;
      line_end_r   <= head_line_end;
    end
  end

  // Place the strobed bytes by address and size
  assign beat_strb = i_wstrb & beat_lanes(beat_addr_r[LANE_W-1:0], cur_size_r);

  always_comb begin
    merged_data = gather_data_r;
    merged_mask = gather_mask_r;
    for (int unsigned q = 0; q < QUARTERS; q++) begin
      for (int unsigned b = 0; b < S_STRB_W; b++) begin
        if (beat_addr_r[OFFSET_W-1:LANE_W] == QUARTER_W'(q) && beat_strb[b]) begin
          merged_data[(q*S_STRB_W+b)*8+:8] = i_wdata[b*8+:8];
          merged_mask[q*S_STRB_W+b]        = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gather_mask_r <= '0;
    end else if (beat && !cur_err_r) begin
      gather_mask_r <= line_end ? '0 : merged_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat && !cur_err_r && !line_end) begin
      gather_data_r <= merged_data;
    end
  end

  // Classify the line by the burst's own layout: a hinted line inside the window is a header
  // or payload line
  assign line_stash = beat_line[PAGE_W-OFFSET_W-1] ? cur_stash_high_r : cur_stash_low_r;

  always_comb begin
    line_kind = REQ_WRITE;
    line_part = cur_part_r;
    if (line_stash) begin
      if (stash_header(
              cur_layout_r.buf_size, cur_layout_r.hdr_lines, beat_line[BUF_LINE_W-1:0]
          )) begin
        line_kind = REQ_STASH;
        line_part = cur_layout_r.part;
      end else begin
        line_kind = REQ_WRITE_NA;
      end
    end
  end

  // Complete a line without strobes here; it is counted toward the burst's B but never sent
  assign line_done = beat && !cur_err_r && line_end;
  assign line_send = line_done && merged_mask != '0;

  always_ff @(posedge i_clk) begin
    if (load_cur) begin
      sent_cnt_r <= '0;
    end else if (line_send) begin
      sent_cnt_r <= sent_cnt_r + 1'b1;
    end
  end

  // Hand a finished line to the request arbiter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_valid_r <= 1'b0;
    end else if (line_send) begin
      send_valid_r <= 1'b1;
    end else if (i_req_take) begin
      send_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat && !cur_err_r && line_end) begin
      send_r.kind      <= line_kind;
      send_r.addr      <= beat_line;
      send_r.part      <= line_part;
      send_r.port      <= port_t'(PORT_ID);
      send_r.tag       <= (ROB_W)'(trk_idx_r);
      send_r.not_ready <= cur_not_ready_r;
      send_r.wmask     <= merged_mask;
      send_r.wdata     <= merged_data;
      send_slice_r     <= slice_hash(beat_line, i_slices_log2);
    end
  end

  assign o_req_valid = send_valid_r;
  assign o_req       = send_r;
  assign o_req_slice = send_slice_r;

  assign o_idle      = !head_valid && !cur_valid_r && !send_valid_r;

`ifndef SYNTHESIS
  a_take_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_take |-> o_req_valid);

  burst_lines_t cur_lines_r;

  always_ff @(posedge i_clk) begin
    if (load_cur) begin
      cur_lines_r <= wr_lines(head.addr[OFFSET_W-1:0], head.len, head.size, head.burst);
    end
  end

  a_class_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_cur && (head.not_ready || head.hint) |-> check_valid);

  // Model the bursts that wait for their class; each takes the oldest class
  logic [ADDR_W-1:PAGE_W] checked_q    [$];
  logic [ADDR_W-1:PAGE_W] checked_head;
  logic                   checked_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checked_q.delete();
    end else begin
      if (check_pop && checked_q.size() != 0) begin
        void'(checked_q.pop_front());
      end
      if (check_push) begin
        checked_q.push_back(i_awaddr[ADDR_W-1:PAGE_W]);
      end
    end
  end

  always_comb begin
    checked_any  = checked_q.size() != 0;
    checked_head = checked_any ? checked_q[0] : '0;
  end

  a_class_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_pop |-> checked_any && checked_head == head.addr[ADDR_W-1:PAGE_W]);

  a_sent_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      burst_done |-> o_trk_wdone_sent <= (cur_err_r ? '0 : cur_lines_r));

  if (!STASH_PORT) begin : g_plain_check
    a_plain_writes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) line_send |-> line_kind == REQ_WRITE);
  end

  a_no_send_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat && !cur_err_r && line_end |-> !send_valid_r);

  a_line_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cur_valid_r |-> line_end_r == (beat_last || cur_burst_r == AXI_BURST_FIXED ||
      beat_cross(
      beat_addr_r[OFFSET_W-1:0], cur_size_r, cur_burst_r, cur_wrap_lines
  )));

  a_burst_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_done == (beat && beat_last));

  a_wlast_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat |-> i_wlast == beat_last);

  a_burst_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_push |-> i_awsize <= SIZE_W'(MAX_SIZE) && i_awburst != 2'b11 &&
      (i_awburst != AXI_BURST_FIXED || i_awlen <= AXI_LEN_W'(MAX_FIXED_LEN)));

  a_wrap_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_push && i_awburst == AXI_BURST_WRAP |->
      (i_awlen == 8'd1 || i_awlen == 8'd3 || i_awlen == 8'd7 || i_awlen == 8'd15) &&
      (i_awaddr[LANE_W-1:0] & size_mask(
      i_awsize
  )) == '0);

  a_incr_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_push && i_awburst == AXI_BURST_INCR |->
      incr_in_page(
      i_awaddr[PAGE_W-1:0], i_awlen, i_awsize
  ));
`endif

endmodule
