// Slice FIFO with reserved slots

module pt_slice_fifo #(
  parameter  int unsigned WIDTH   = 8,
  parameter  int unsigned DEPTH   = 8,
  parameter  int unsigned CREDITS = 4,
  localparam int unsigned CNT_W   = $clog2(DEPTH + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  // A slot is reserved ahead of its push and given back with it or without it. o_room is set
  // while a slot can be reserved.
  input  logic i_reserve,
  input  logic i_release,
  output logic o_room,

  input logic             i_push,
  input logic [WIDTH-1:0] i_data,

  // Wire side: drive flops out, one entry a credit. The drive flops are the head register,
  // loaded straight from the push when the FIFO is empty.
  output logic             o_valid,
  output logic [WIDTH-1:0] o_data,
  input  logic             i_credit,

  // Nothing queued or reserved, nothing on the wire and every credit home
  output logic o_idle
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);

  logic [   DEPTH-1:0][WIDTH-1:0] entry_r;
  logic [   PTR_W-1:0]            head_r;
  logic [   PTR_W-1:0]            tail_r;
  logic [   CNT_W-1:0]            count_r;
  logic [   CNT_W-1:0]            reserved_r;
  logic                           room_r;
  logic [   CNT_W-1:0]            free;
  logic [   CNT_W-1:0]            count_kept;
  logic [   CNT_W-1:0]            reserved_next;
  logic [        15:0]            room_next;
  logic                           pop;
  logic                           out_valid_r;
  logic [   WIDTH-1:0]            out_r;
  logic                           credit_r;
  logic [CREDIT_W-1:0]            credits_r;

  // Send the oldest entry while the receiver has room; a push into an empty FIFO is
  // written at the tail and popped at once
  assign pop  = (credits_r != '0) && ((count_r != '0) || i_push);
  assign free = CNT_W'(DEPTH) - count_r - reserved_r;

  // Find the room of the next cycle for each combination of the reservation, the push, the
  // release and the pop, which all come late, so they only select
  always_comb begin
    for (int c = 0; c < 16; c++) begin
      logic reserve;
      logic pushed;
      logic released;
      logic popped;
      {reserve, pushed, released, popped} = 4'(c);
      room_next[c] = free + CNT_W'(popped) + CNT_W'(released) >=
          CNT_W'(1) + CNT_W'(pushed) + CNT_W'(reserve);
    end
  end

  // Count the next state from precomputed values for the same reason
  assign count_kept = count_r + CNT_W'(i_push);

  always_comb begin
    unique case ({
      i_reserve, i_release
    })
      2'b10:   reserved_next = reserved_r + 1'b1;
      2'b01:   reserved_next = reserved_r - 1'b1;
      default: reserved_next = reserved_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r     <= '0;
      tail_r     <= '0;
      count_r    <= '0;
      reserved_r <= '0;
      room_r     <= 1'b1;
    end else begin
      head_r     <= head_r + PTR_W'(pop);
      tail_r     <= tail_r + PTR_W'(i_push);
      count_r    <= pop ? count_kept - 1'b1 : count_kept;
      reserved_r <= reserved_next;
      room_r     <= room_next[{i_reserve, i_push, i_release, pop}];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) entry_r[tail_r] <= i_data;
  end

  // Drive the wire and count the receiver's free entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      credit_r    <= 1'b0;
      credits_r   <= CREDIT_W'(CREDITS);
    end else begin
      out_valid_r <= pop;
      credit_r    <= i_credit;
      credits_r   <= credits_r + CREDIT_W'(credit_r) - CREDIT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) out_r <= (count_r != '0) ? entry_r[head_r] : i_data;
  end

  assign o_valid = out_valid_r;
  assign o_data = out_r;
  assign o_idle  = (count_r == '0) && (reserved_r == '0) && !out_valid_r && !credit_r &&
      (credits_r == CREDIT_W'(CREDITS));
  assign o_room = room_r;

`ifndef SYNTHESIS
  initial begin
    assert (CREDITS >= 1)
    else $fatal(1, "pt_slice_fifo: CREDITS must be at least 1");
  end

  // Credits: never sent without one, never more back than were sent
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credits_r <= CREDIT_W'(CREDITS));
  a_credit_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      credit_r |-> credits_r != CREDIT_W'(CREDITS));
  a_credit_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> credits_r != '0);
  a_no_wire_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid);

  // A push uses a slot reserved earlier or in this cycle
  a_push_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> i_release);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r + reserved_r <= CNT_W'(DEPTH));
  a_room_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) room_r == (free != '0));
  a_reserve_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reserve |-> room_r);
  a_release_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> reserved_r != '0);
`endif

endmodule
