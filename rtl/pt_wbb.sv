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

  // Entries not yet handed to the memory port
  output logic       [NUM_WBB-1:0] o_cam_valid,
  output line_addr_t [NUM_WBB-1:0] o_cam_addr,

  // Oldest entry to the memory port
  output logic      o_mem_valid,
  input  logic      i_mem_ready,
  output wb_entry_t o_mem,

  output logic o_idle
);

  localparam int unsigned COUNT_W = WBB_W + 1;

  logic        [NUM_WBB-1:0] valid_r;
  line_addr_t  [NUM_WBB-1:0] addr_r;
  line_mask_t  [NUM_WBB-1:0] mask_r;
  word_flags_t [NUM_WBB-1:0] poison_r;
  wbb_idx_t                  head_r;
  wbb_idx_t                  tail_r;
  wbb_idx_t                  head_step;
  line_addr_t                head_stay_addr;
  line_addr_t                head_step_addr;
  line_addr_t                head_addr_r;
  logic        [COUNT_W-1:0] count_r;
  logic                      data_ok_r;
  logic                      push;
  logic                      pop;
  line_data_t                head_data;

  assign o_push_ready = count_r != COUNT_W'(NUM_WBB);
  assign push         = i_push_valid && o_push_ready;
  assign pop          = o_mem_valid && i_mem_ready;

  // Line data, read at the head every cycle
  pt_ram_1r1w #(
    .DEPTH(NUM_WBB),
    .WIDTH(LINE_W)
  ) u_data (
    .i_clk  (i_clk),
    .i_re   (count_r != '0),
    .i_raddr(head_r),
    .o_rdata(head_data),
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

  // Occupancy and order
  // The head's data is valid one cycle after a read of an unchanged head. A
  // pop moves the head, so hand-offs come at most every other cycle, which
  // matches the two W beats of a line. The head's address is therefore shown
  // a cycle before the head is offered, and the memory port relies on that.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      head_r    <= '0;
      tail_r    <= '0;
      count_r   <= '0;
      data_ok_r <= 1'b0;
    end else begin
      if (pop) begin
        valid_r[head_r] <= 1'b0;
        head_r          <= head_r + 1'b1;
      end
      if (push) begin
        valid_r[tail_r] <= 1'b1;
        tail_r          <= tail_r + 1'b1;
      end
      count_r   <= count_r + COUNT_W'(push) - COUNT_W'(pop);
      data_ok_r <= (count_r != '0) && !pop;
    end
  end

  // Keep the head's address in its own flop. The memory port compares it against every line
  // awaiting B, so it must not start behind the head pointer's read mux.
  // The pop comes late from the memory port's grant, so it only picks between the two
  // candidates.
  assign head_step      = head_r + 1'b1;
  assign head_stay_addr = (push && tail_r == head_r) ? i_push.addr : addr_r[head_r];
  assign head_step_addr = (push && tail_r == head_step) ? i_push.addr : addr_r[head_step];

  always_ff @(posedge i_clk) begin
    head_addr_r <= pop ? head_step_addr : head_stay_addr;
  end

  // Hand the oldest entry over whole
  assign o_mem_valid  = data_ok_r;
  assign o_mem.addr   = head_addr_r;
  assign o_mem.mask   = mask_r[head_r];
  assign o_mem.poison = poison_r[head_r];
  assign o_mem.data   = head_data;

  assign o_free_count = COUNT_W'(NUM_WBB) - count_r;
  assign o_cam_valid  = valid_r;
  assign o_cam_addr   = addr_r;
  assign o_idle       = count_r == '0;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  int unsigned occupied;

  assign occupied = $countones(valid_r);

  // Handshakes
  a_push_stable :
  assert property (i_push_valid && !o_push_ready |=> i_push_valid && $stable(i_push));

  a_mem_stable :
  assert property (o_mem_valid && !i_mem_ready |=> o_mem_valid && $stable(o_mem));

  // The memory port checks the head's address a cycle before it takes the head
  a_mem_addr_ahead :
  assert property (o_mem_valid |-> $past(o_mem.addr) == o_mem.addr);

  // Occupancy
  a_no_overflow :
  assert property (count_r <= COUNT_W'(NUM_WBB));

  a_valid_matches_count :
  assert property (occupied == int'(count_r));

  a_head_addr :
  assert property (count_r != '0 |-> head_addr_r == addr_r[head_r]);

  a_head_valid :
  assert property (o_mem_valid |-> valid_r[head_r]);

  a_push_into_free :
  assert property (push |-> !valid_r[tail_r]);
`endif

endmodule
