// Victim read-out into the write-back buffer

module pt_slice_victim
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Read-out started at P3, taking WBB room now or with room held since P0
  input  logic       i_read,
  input  logic       i_read_held,
  input  line_addr_t i_addr,
  output logic       o_credit,

  // Room held at P0 by a pass that cannot retry (a walker invalidation), given back at P3
  // when it reads nothing. The P0 credit leaves one entry for a read-out at P3.
  input  logic i_hold,
  input  logic i_hold_drop,
  output logic o_hold_credit,

  // Victim halves from the data array, also those of a forwarded victim that is written back
  // A victim half needs no port, slot or corrected-word flags
  input logic  i_dres_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input dres_t i_dres,
  /* verilator lint_on UNUSEDSIGNAL */

  // Lines from the MSHR file and the retention queue, behind victims
  input  logic      i_mshr_valid,
  output logic      o_mshr_ready,
  input  wb_entry_t i_mshr,
  input  logic      i_retq_valid,
  output logic      o_retq_ready,
  input  wb_entry_t i_retq,

  // WBB input
  output logic                o_push_valid,
  input  logic                i_push_ready,
  output wb_entry_t           o_push,
  input  logic      [WBB_W:0] i_free_count,

  // Read-outs whose data has not reached the WBB, for the hazard compare
  output logic       [READOUT_DEPTH-1:0] o_cam_valid,
  output line_addr_t [READOUT_DEPTH-1:0] o_cam_addr,

  output logic o_idle
);

  localparam int unsigned ADDR_DEPTH = READOUT_DEPTH;
  localparam int unsigned PTR_W = $clog2(ADDR_DEPTH);

  line_addr_t [      ADDR_DEPTH-1:0] addr_r;
  logic       [           PTR_W-1:0] head_r;
  logic       [           PTR_W-1:0] tail_r;
  logic       [             PTR_W:0] pending_r;
  logic       [             WBB_W:0] reserved_r;
  half_data_t                        low_data_r;
  logic       [WORDS_PER_LINE/2-1:0] low_poison_r;
  logic                              victim_half;
  logic                              victim_push;
  logic                              mshr_push;
  logic                              retq_push;
  logic                              line_room;
  logic                              read_any;
  logic                              read_q;
  logic                              read_credit_q;
  line_addr_t                        addr_q;
  logic       [             WBB_W:0] reserved_base;
  logic                              hold_up;
  logic                              hold_down;
  logic                              line_push;
  logic       [                 3:0] room_above;
  logic       [                 2:0] room;
  logic       [             PTR_W:0] pending_base;
  wb_entry_t                         victim_entry;
  logic       [ADDR_DEPTH-1:0][PTR_W-1:0] cam_offset;

  assign read_any    = i_read || i_read_held;
  assign victim_half = i_dres_valid &&
      ((i_dres.dst == DDST_VICTIM) || ((i_dres.dst == DDST_FWD) && i_dres.writeback));
  assign victim_push = victim_half && i_dres.half;

  // Hold the low half until the high half arrives
  always_ff @(posedge i_clk) begin
    if (victim_half && !i_dres.half) begin
      low_data_r   <= i_dres.data;
      low_poison_r <= i_dres.poison;
    end
  end

  // Register the read-outs of P3 with their addresses, so the P3 decision loads two flops
  // only. They reach the address FIFO and the counts a cycle later, well before their data.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_q        <= 1'b0;
      read_credit_q <= 1'b0;
    end else begin
      read_q        <= read_any;
      read_credit_q <= i_read;
    end
  end

  always_ff @(posedge i_clk) begin
    addr_q <= i_addr;
  end

  // Victim addresses in read-out order. Holds from P0 and their returns at P3 arrive late
  // and pick among sums formed ahead.
  assign pending_base  = pending_r - (PTR_W + 1)'(victim_push);
  assign reserved_base = reserved_r + (WBB_W + 1)'(read_credit_q) - (WBB_W + 1)'(victim_push);
  assign hold_up       = i_hold && !i_hold_drop;
  assign hold_down     = i_hold_drop && !i_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r     <= '0;
      tail_r     <= '0;
      pending_r  <= '0;
      reserved_r <= '0;
    end else begin
      tail_r    <= tail_r + PTR_W'(read_q);
      head_r    <= head_r + PTR_W'(victim_push);
      pending_r <= pending_base + (PTR_W + 1)'(read_q);
      if (hold_up) begin
        reserved_r <= reserved_base + (WBB_W + 1)'(1);
      end else if (hold_down) begin
        reserved_r <= reserved_base - (WBB_W + 1)'(1);
      end else begin
        reserved_r <= reserved_base;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_q) addr_r[tail_r] <= addr_q;
  end


  // Show the pending read-outs to the hazard compare until their push. The retention queue
  // drops its victim at the install, which can come before the victim's data, so without
  // these a request could miss the line while its only copy is on the way to the WBB.
  always_comb begin
    for (int k = 0; k < ADDR_DEPTH; k++) begin
      cam_offset[k]  = PTR_W'(k) - head_r;
      o_cam_valid[k] = {1'b0, cam_offset[k]} < pending_r;
      o_cam_addr[k]  = addr_r[k];
    end
  end

  assign victim_entry.addr   = addr_r[head_r];
  assign victim_entry.mask   = '1;
  assign victim_entry.poison = {i_dres.poison, low_poison_r};
  assign victim_entry.data   = {i_dres.data, low_data_r};

  // A victim takes the WBB input first; MSHR lines, then lines the retention queue could not
  // place, use entries no victim has reserved. Every room test compares the free count with
  // the reservation count plus a constant, and the read-out in its register and a line pushed
  // now pick the result.
  always_comb begin
    for (int k = 0; k < 4; k++) begin
      room_above[k] = i_free_count > (reserved_r + (WBB_W + 1)'(k));
    end
    for (int k = 0; k < 3; k++) begin
      room[k] = read_credit_q ? room_above[k+1] : room_above[k];
    end
  end

  assign line_room     = !victim_push && i_push_ready && room[0];
  assign o_mshr_ready  = line_room;
  assign mshr_push     = i_mshr_valid && o_mshr_ready;
  assign o_retq_ready  = line_room && !i_mshr_valid;
  assign retq_push     = i_retq_valid && o_retq_ready;
  assign line_push     = mshr_push || retq_push;
  assign o_credit      = line_push ? room[1] : room[0];
  assign o_hold_credit = line_push ? room[2] : room[1];

  assign o_push_valid  = victim_push || mshr_push || retq_push;
  assign o_push        = victim_push ? victim_entry : (mshr_push ? i_mshr : i_retq);
  assign o_idle        = (pending_r == '0) && !read_q;

`ifndef SYNTHESIS
  // A victim always finds its reserved entry
  a_victim_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) victim_push |-> i_push_ready);

  // Every victim half belongs to a read-out
  a_victim_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) victim_half |-> pending_r != '0);

  // Address FIFO and reservations stay in range
  a_pending_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r <= (PTR_W + 1)'(ADDR_DEPTH));
  a_read_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_q |-> (pending_r != (PTR_W + 1)'(ADDR_DEPTH)) || victim_push);
  a_reserved_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reserved_r + (WBB_W + 1)'(read_credit_q) <= i_free_count);
`endif

endmodule
