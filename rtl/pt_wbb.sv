// Write-back buffer

module pt_wbb
  import pt_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Lines from the slice
  input  logic                i_push_valid,
  output logic                o_push_ready,
  input  wb_entry_t           i_push,
  output logic      [WBB_W:0] o_free_count,

  // Every entry until the memory port returns its credit
  output logic       [NUM_WBB-1:0] o_cam_valid,
  output line_addr_t [NUM_WBB-1:0] o_cam_addr,

  // Oldest unsent entry to the memory port, one a credit. A credit comes back, in send order,
  // once the line has entered the port's write table, and frees the oldest entry.
  output logic      o_mem_valid,
  output wb_entry_t o_mem,
  input  logic      i_mem_credit,
  output logic      o_free,

  output logic o_idle
);

  localparam int unsigned COUNT_W = WBB_W + 1;
  localparam int unsigned CREDIT_W = $clog2(WB_CREDITS + 1);

  logic        [ NUM_WBB-1:0] valid_r;
  line_addr_t  [ NUM_WBB-1:0] addr_r;
  line_mask_t  [ NUM_WBB-1:0] mask_r;
  word_flags_t [ NUM_WBB-1:0] poison_r;
  wbb_idx_t                   head_r;
  wbb_idx_t                   send_r;
  wbb_idx_t                   tail_r;
  logic        [ COUNT_W-1:0] count_r;
  logic        [ COUNT_W-1:0] unsent_r;
  logic                       read_r;
  wbb_idx_t                   read_idx_r;
  logic                       out_valid_r;
  wb_entry_t                  out_r;
  logic                       credit_r;
  logic        [CREDIT_W-1:0] credits_r;
  logic                       push;
  logic                       send;
  line_data_t                 read_data;

  assign o_push_ready = count_r != COUNT_W'(NUM_WBB);
  assign push         = i_push_valid && o_push_ready;

  // Send the oldest unsent entry while the memory port has room. An entry pushed in this
  // cycle is sent from the next one, when its data can be read.
  assign send         = (unsent_r != '0) && (credits_r != '0);

  // Line data, read for the entry being sent
  pt_ram_1r1w #(
    .DEPTH(NUM_WBB),
    .WIDTH(LINE_W)
  ) u_data (
    .i_clk  (i_clk),
    .i_re   (send),
    .i_raddr(send_r),
    .o_rdata(read_data),
    .i_we   (push),
    .i_waddr(tail_r),
    .i_wdata(i_push.data)
  );

  // Address, strobes and poison in flops for the CAM
  always_ff @(posedge i_clk) begin
    if (push) begin
      addr_r[tail_r]   <= i_push.addr;
      mask_r[tail_r]   <= i_push.mask;
      poison_r[tail_r] <= i_push.poison;
    end
  end

  // Occupancy and order: entries are allocated at the tail, sent from the send pointer and
  // freed at the head as their credits return
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      head_r    <= '0;
      send_r    <= '0;
      tail_r    <= '0;
      count_r   <= '0;
      unsent_r  <= '0;
      read_r    <= 1'b0;
      credit_r  <= 1'b0;
      credits_r <= CREDIT_W'(WB_CREDITS);
    end else begin
      if (credit_r) begin
        valid_r[head_r] <= 1'b0;
        head_r          <= head_r + 1'b1;
      end
      if (push) begin
        valid_r[tail_r] <= 1'b1;
        tail_r          <= tail_r + 1'b1;
      end
      if (send) send_r <= send_r + 1'b1;
      count_r   <= count_r + COUNT_W'(push) - COUNT_W'(credit_r);
      unsent_r  <= unsent_r + COUNT_W'(push) - COUNT_W'(send);
      read_r    <= send;
      credit_r  <= i_mem_credit;
      credits_r <= credits_r + CREDIT_W'(credit_r) - CREDIT_W'(send);
    end
  end

  always_ff @(posedge i_clk) begin
    if (send) read_idx_r <= send_r;
  end

  // Drive the wire from flops, loaded in the cycle after the data read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_r) begin
      out_r.addr   <= addr_r[read_idx_r];
      out_r.mask   <= mask_r[read_idx_r];
      out_r.poison <= poison_r[read_idx_r];
      out_r.data   <= read_data;
    end
  end

  assign o_mem_valid = out_valid_r;
  assign o_mem = out_r;
  assign o_free = credit_r;
  assign o_free_count = COUNT_W'(NUM_WBB) - count_r;
  assign o_cam_valid = valid_r;
  assign o_cam_addr = addr_r;
  assign o_idle       = (count_r == '0) && !read_r && !out_valid_r && !credit_r &&
      (credits_r == CREDIT_W'(WB_CREDITS));

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  int unsigned occupied;

  assign occupied = $countones(valid_r);

  // Handshake of the slice side
  a_push_stable :
  assert property (i_push_valid && !o_push_ready |=> i_push_valid && $stable(i_push));

  // Occupancy
  a_no_overflow :
  assert property (count_r <= COUNT_W'(NUM_WBB));

  a_valid_matches_count :
  assert property (occupied == int'(count_r));

  a_unsent_in_count :
  assert property (unsent_r <= count_r);

  a_push_into_free :
  assert property (push |-> !valid_r[tail_r]);

  a_send_pointer :
  assert property (send_r == head_r + wbb_idx_t'(count_r - unsent_r));

  // Credits: the entries sent and not yet freed never exceed the port's room, a credit
  // always frees a sent entry, and the count never passes its full value
  a_credit_range :
  assert property (credits_r <= CREDIT_W'(WB_CREDITS));

  a_in_flight :
  assert property (count_r - unsent_r == COUNT_W'(WB_CREDITS - credits_r));

  a_credit_for_sent :
  assert property (credit_r |-> count_r != unsent_r && valid_r[head_r]);

  a_credit_overflow :
  assert property (credit_r |-> credits_r != CREDIT_W'(WB_CREDITS));

  // A sent entry stays in the CAM until its credit frees it
  a_sent_held :
  assert property (read_r |-> valid_r[read_idx_r]);

  a_no_wire_in_reset :
  assert property (@(posedge i_clk) disable iff (1'b0) !i_rst_n |=> !o_mem_valid);
`endif

endmodule
