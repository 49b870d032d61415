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

  // To the response crossbar
  output logic     o_rd_valid,
  input  logic     i_rd_ready,
  output rd_resp_t o_rd,

  output logic o_empty
);

  localparam int unsigned PTR_W = $clog2(RETURN_DEPTH);
  localparam int unsigned LINE_SLOTS = 2;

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
  assign pop             = o_rd_valid && i_rd_ready;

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

  assign o_rd_valid = count_r != '0;
  assign o_rd       = entry_r[head_r];
  assign o_empty    = (count_r == '0) && (reserved_r == '0);
  assign o_room     = room_r;

`ifndef SYNTHESIS
  // Output held until taken
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_valid && !i_rd_ready) |=> (o_rd_valid && $stable(
      o_rd
  )));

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
