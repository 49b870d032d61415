// Ingress window class

module pt_ingress_class
  import pt_pkg::*;
  import pt_ingress_pkg::*;
#(
  parameter bit          STASH = 1'b0,
  parameter int unsigned DEPTH = 2
) (
  input logic i_clk,
  input logic i_rst_n,

  // Window bounds, WINDOW_STAGES cycles behind the configuration. Without STASH only the
  // CAR window is compared.
  input car_bounds_t   i_car,
  // verilator lint_off UNUSEDSIGNAL
  input stash_bounds_t i_stash,
  input stash_layout_t i_layout,
  // verilator lint_on UNUSEDSIGNAL

  // Bursts that need their class, at their handshake and at their start
  input  logic                           i_push,
  input  logic         [ADDR_W-1:PAGE_W] i_page,
  input  logic                           i_pop,
  output logic                           o_valid,
  output burst_class_t                   o_class
);

  localparam int unsigned LAST = WINDOW_STAGES - 1;
  localparam int unsigned CLASS_W = STASH ? $bits(burst_class_t) : 1;

  logic [WINDOW_STAGES-1:0]                  push_r;
  logic [WINDOW_STAGES-1:0][ADDR_W-1:PAGE_W] page_r;
  logic [      CLASS_W-1:0]                  result_bits;
  logic [      CLASS_W-1:0]                  head_bits;
  logic                                      full;

  // Delay each page by as many stages as the bounds take, so the compare meets the bounds
  // formed from the configuration of the burst's handshake cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_r <= '0;
    end else begin
      push_r <= {push_r[LAST-1:0], i_push};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      page_r[0] <= i_page;
    end
    for (int unsigned s = 1; s < WINDOW_STAGES; s++) begin
      if (push_r[s-1]) begin
        page_r[s] <= page_r[s-1];
      end
    end
  end

  // Compare with the CAR window in 32 KiB granules and with the stash window in 2 KiB
  // granules, both halves of the page. The queue is written straight from the compare, so it
  // is the compare's register.
  if (STASH) begin : g_stash
    burst_class_t result;

    always_comb begin
      result            = '0;
      result.car        = car_inside(i_car, page_r[LAST][ADDR_W-1:CAR_GRAIN_W]);
      result.stash_low  = stash_inside(i_stash, {page_r[LAST], 1'b0});
      result.stash_high = stash_inside(i_stash, {page_r[LAST], 1'b1});
      result.layout     = i_layout;
    end

    assign result_bits = result;
    assign o_class     = head_bits;
  end else begin : g_car
    assign result_bits = car_inside(i_car, page_r[LAST][ADDR_W-1:CAR_GRAIN_W]);

    always_comb begin
      o_class     = '0;
      o_class.car = head_bits[0];
    end
  end

  // Queue the classes in burst order
  pt_fifo #(
    .WIDTH(CLASS_W),
    .DEPTH(DEPTH)
  ) u_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (push_r[LAST]),
    .i_data (result_bits),
    .i_pop  (i_pop),
    .o_data (head_bits),
    .o_valid(o_valid),
    .o_full (full)
  );

`ifndef SYNTHESIS
  // Count the classes pushed and not yet taken. Each belongs to a burst still waiting in the
  // burst queue, which holds DEPTH, so the class queue never overflows.
  int unsigned held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 0;
    end else begin
      held_r <= held_r + 32'(i_push) - 32'(i_pop);
    end
  end

  a_held_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r <= DEPTH);

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_r[LAST] |-> !full);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);
`endif

endmodule
