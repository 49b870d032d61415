// Slice FIFO with reserved slots

module pt_slice_fifo #(
  parameter  int unsigned WIDTH = 8,
  parameter  int unsigned DEPTH = 8,
  localparam int unsigned CNT_W = $clog2(DEPTH + 1)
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

  output logic             o_valid,
  input  logic             i_ready,
  output logic [WIDTH-1:0] o_data,

  output logic o_empty
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [DEPTH-1:0][WIDTH-1:0] entry_r;
  logic [PTR_W-1:0]            head_r;
  logic [PTR_W-1:0]            tail_r;
  logic [CNT_W-1:0]            count_r;
  logic [CNT_W-1:0]            reserved_r;
  logic                        room_r;
  logic [CNT_W-1:0]            free;
  logic [CNT_W-1:0]            count_kept;
  logic [CNT_W-1:0]            reserved_next;
  logic [     15:0]            room_next;
  logic                        pop;

  assign pop  = o_valid && i_ready;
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

  assign o_valid = count_r != '0;
  assign o_data  = entry_r[head_r];
  assign o_empty = (count_r == '0) && (reserved_r == '0);
  assign o_room  = room_r;

`ifndef SYNTHESIS
  // Output held until taken
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready) |=> (o_valid && $stable(
      o_data
  )));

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
