// Read return queue

module pt_return_queue
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Slots reserved by reads at P0 and given back at P3 by reads that miss. o_room is set while
  // a read can reserve its two slots.
  input  logic i_reserve,
  input  logic i_release,
  output logic o_room,

  // Halves from the data array, which never waits
  // Corrected-word flags go to the error counters, not to the requester
  input logic  i_dres_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input dres_t i_dres,
  /* verilator lint_on UNUSEDSIGNAL */

  // Answers from the MSHR file
  input  logic     i_ret_valid,
  output logic     o_ret_ready,
  input  rd_resp_t i_ret,

  // To the response crossbar, one half a credit. The drive flops are the queue's head
  // register, and a half that finds the queue empty goes into them straight from its push.
  output logic     o_rd_valid,
  output rd_resp_t o_rd,
  input  logic     i_rd_credit,

  // Nothing queued or reserved, nothing on the wire and every credit home
  output logic o_idle
);

  localparam int unsigned PTR_W = $clog2(RETURN_DEPTH);
  localparam int unsigned LINE_SLOTS = 2;
  localparam int unsigned CREDIT_W = $clog2(RD_CREDITS + 1);

  rd_resp_t [RETURN_DEPTH-1:0] entry_r;
  logic     [       PTR_W-1:0] head_r;
  logic     [       PTR_W-1:0] tail_r;
  logic     [RETURN_CNT_W-1:0] count_r;
  logic     [RETURN_CNT_W-1:0] reserved_r;
  logic                        room_r;
  logic     [RETURN_CNT_W-1:0] free;
  logic     [RETURN_CNT_W-1:0] count_kept;
  logic     [RETURN_CNT_W-1:0] reserved_kept;
  logic     [RETURN_CNT_W-1:0] reserved_next;
  logic     [RETURN_CNT_W-1:0] free_kept;
  logic     [             7:0] room_next;
  logic     [             7:0] ret_room_next;
  logic                        ret_room_r;
  logic                        dres_push;
  logic                        ret_push;
  logic                        pop;
  rd_resp_t                    dres_entry;
  logic                        out_valid_r;
  rd_resp_t                    out_r;
  logic                        credit_r;
  logic     [    CREDIT_W-1:0] credits_r;

  // Turn a data half into a response; err marks 16-byte beats with an uncorrectable word
  assign dres_push       = i_dres_valid && i_dres.dst == DDST_RESP;
  assign dres_entry.port = i_dres.port;
  assign dres_entry.slot = i_dres.slot;
  assign dres_entry.half = i_dres.half;
  assign dres_entry.err  = {|i_dres.poison[3:2], |i_dres.poison[1:0]};
  assign dres_entry.data = i_dres.data;

  // Keep room for a read reserved in the same cycle
  assign free            = RETURN_CNT_W'(RETURN_DEPTH) - count_r - reserved_r;
  assign o_ret_ready     = ret_room_r;
  assign ret_push        = i_ret_valid && o_ret_ready;

  // Send the oldest half whenever the crossbar has a free entry for it. With the queue empty
  // the oldest half is the one pushed in this cycle, the data half ahead of an MSHR answer,
  // which is also written at the tail and popped at once.
  assign pop             = (credits_r != '0) && ((count_r != '0) || dres_push || ret_push);

  // Count the next state from precomputed values, because the reservation from the arbiter's
  // grant, the release at P3 and the pop toward the crossbar come late and only select
  assign count_kept      = count_r + RETURN_CNT_W'(dres_push) + RETURN_CNT_W'(ret_push);
  assign reserved_kept   = reserved_r - RETURN_CNT_W'(dres_push);

  always_comb begin
    unique case ({
      i_reserve, i_release
    })
      2'b10:   reserved_next = reserved_kept + RETURN_CNT_W'(LINE_SLOTS);
      2'b01:   reserved_next = reserved_kept - RETURN_CNT_W'(LINE_SLOTS);
      default: reserved_next = reserved_kept;
    endcase
  end

  // Find the room of the next cycle for each combination of the late events (a reservation,
  // a release at P3, a pop toward the crossbar). A data half moves a reserved slot into the
  // queue and leaves the free count alone.
  assign free_kept = free - RETURN_CNT_W'(ret_push);

  always_comb begin
    for (int c = 0; c < 8; c++) begin
      logic                    reserve;
      logic                    release_slots;
      logic                    popped;
      logic [RETURN_CNT_W-1:0] avail;
      logic [RETURN_CNT_W-1:0] wanted;
      {reserve, release_slots, popped} = 3'(c);
      avail = free_kept + RETURN_CNT_W'(popped) + (release_slots ? RETURN_CNT_W'(LINE_SLOTS) : '0);
      wanted = RETURN_CNT_W'(LINE_SLOTS) + (reserve ? RETURN_CNT_W'(LINE_SLOTS) : '0);
      room_next[c] = avail >= wanted;
      ret_room_next[c] = avail > wanted;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r     <= '0;
      tail_r     <= '0;
      count_r    <= '0;
      reserved_r <= '0;
      room_r     <= 1'b1;
      ret_room_r <= 1'b1;
    end else begin
      head_r     <= head_r + PTR_W'(pop);
      tail_r     <= tail_r + PTR_W'(dres_push) + PTR_W'(ret_push);
      count_r    <= pop ? count_kept - 1'b1 : count_kept;
      reserved_r <= reserved_next;
      room_r     <= room_next[{i_reserve, i_release, pop}];
      ret_room_r <= ret_room_next[{i_reserve, i_release, pop}];
    end
  end

  always_ff @(posedge i_clk) begin
    if (dres_push) entry_r[tail_r] <= dres_entry;
    if (ret_push) entry_r[tail_r+PTR_W'(dres_push)] <= i_ret;
  end

  // Drive the wire and count the crossbar's free entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      credit_r    <= 1'b0;
      credits_r   <= CREDIT_W'(RD_CREDITS);
    end else begin
      out_valid_r <= pop;
      credit_r    <= i_rd_credit;
      credits_r   <= credits_r + CREDIT_W'(credit_r) - CREDIT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      if (count_r != '0) out_r <= entry_r[head_r];
      else if (dres_push) out_r <= dres_entry;
      else out_r <= i_ret;
    end
  end

  assign o_rd_valid = out_valid_r;
  assign o_rd = out_r;
  assign o_idle     = (count_r == '0) && (reserved_r == '0) && !out_valid_r && !credit_r &&
      (credits_r == CREDIT_W'(RD_CREDITS));
  assign o_room = room_r;

`ifndef SYNTHESIS
  // Credits: never sent without one, never more back than were sent
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credits_r <= CREDIT_W'(RD_CREDITS));
  a_credit_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      credit_r |-> credits_r != CREDIT_W'(RD_CREDITS));
  a_credit_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> credits_r != '0);
  a_no_wire_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_rd_valid);

  // MSHR answer held until taken
  a_ret_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_ret_valid && !o_ret_ready) |=> (i_ret_valid && $stable(
      i_ret
  )));

  // Every data half was reserved, and the queue never overflows
  a_dres_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dres_push |-> reserved_r != '0);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r + reserved_r <= RETURN_CNT_W'(RETURN_DEPTH));
  a_room_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      room_r == (free >= RETURN_CNT_W'(LINE_SLOTS)));
  a_ret_room_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ret_room_r == (free > RETURN_CNT_W'(LINE_SLOTS)));
  a_reserve_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reserve |-> room_r);
  a_release_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release |-> reserved_r >= RETURN_CNT_W'(LINE_SLOTS));
`endif

endmodule
