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

  // Window bounds, WINDOW_STAGES cycles behind the configuration, and the flags that the bounds
  // of the previous cycle matched its configuration. Without STASH only the CAR window is
  // compared.
  input car_bounds_t   i_car,
  input logic          i_car_steady,
  input logic          i_car_live,
  // verilator lint_off UNUSEDSIGNAL
  input stash_bounds_t i_stash,
  input stash_layout_t i_layout,
  input logic          i_stash_steady,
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

  logic                                              steady;
  burst_class_t                                      early;
  burst_class_t                                      early_r;
  burst_class_t                                      early_class;
  logic                                              early_ok;
  logic         [WINDOW_STAGES-1:0]                  push_r;
  logic         [WINDOW_STAGES-1:0][ADDR_W-1:PAGE_W] page_r;
  logic         [           LAST:1]                  late_r;
  burst_class_t                                      late;
  // Without STASH only the CAR bit is queued
  // verilator lint_off UNUSEDSIGNAL
  burst_class_t                                      result;
  // verilator lint_on UNUSEDSIGNAL
  logic         [      CLASS_W-1:0]                  result_bits;
  logic         [      CLASS_W-1:0]                  head_bits;
  burst_class_t                                      head;
  logic                                              queue_push;
  logic                                              queue_pop;
  logic                                              queue_valid;
  logic                                              bypass;
  logic                                              full;

  // Classify a page against the bounds in 32 KiB granules for CAR and 2 KiB granules for the
  // stash window, both halves of the page
  function automatic burst_class_t classify(input car_bounds_t car, input stash_bounds_t stash,
                                            input stash_layout_t layout,
                                            input logic [ADDR_W-1:PAGE_W] page);
    burst_class_t value;
    value     = '0;
    value.car = car_inside(car, page[ADDR_W-1:CAR_GRAIN_W]);
    if (STASH) begin
      value.stash_low  = stash_inside(stash, {page, 1'b0});
      value.stash_high = stash_inside(stash, {page, 1'b1});
      value.layout     = layout;
    end
    return value;
  endfunction

  assign steady = i_car_steady && (!STASH || i_stash_steady);

  // Compare each page at its handshake with the bounds as they stand. The result holds for the
  // burst only if the configuration had not changed over the cycles that the bounds lag,
  // which the steady flags tell one cycle later.
  assign early  = classify(i_car, i_stash, i_layout, i_page);

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      early_r <= early;
    end
  end

  // Take the early class unless the bounds lagged a change or an older burst still waits for
  // its late compare. The exit boundary looks one cycle past the handshake, so the live bit
  // is taken again here.
  assign early_ok = push_r[0] && steady && !(|late_r);

  always_comb begin
    early_class     = early_r;
    early_class.car = early_r.car && i_car_live;
  end

  // Delay the other pages by as many stages as the bounds take, so the late compare meets the
  // bounds formed from the configuration of the burst's handshake cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_r <= '0;
      late_r <= '0;
    end else begin
      push_r    <= {push_r[LAST-1:0], i_push};
      late_r[1] <= push_r[0] && !early_ok;
      for (int unsigned s = 2; s <= LAST; s++) begin
        late_r[s] <= late_r[s-1];
      end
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

  assign late       = classify(i_car, i_stash, i_layout, page_r[LAST]);

  // Queue the classes in burst order. A late class goes straight from its compare into the
  // queue, and an early one that is not taken at once follows it.
  assign bypass     = i_pop && !queue_valid;
  assign queue_pop  = i_pop && queue_valid;
  assign queue_push = late_r[LAST] || (early_ok && !bypass);
  assign result     = late_r[LAST] ? late : early_class;

  if (STASH) begin : g_stash
    assign result_bits = result;
    assign head        = head_bits;
  end else begin : g_car
    assign result_bits = result.car;

    always_comb begin
      head     = '0;
      head.car = head_bits[0];
    end
  end

  pt_fifo #(
    .WIDTH(CLASS_W),
    .DEPTH(DEPTH)
  ) u_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (queue_push),
    .i_data (result_bits),
    .i_pop  (queue_pop),
    .o_data (head_bits),
    .o_valid(queue_valid),
    .o_full (full)
  );

  // Offer the head of the queue, else the early class of the newest burst
  assign o_valid = queue_valid || early_ok;
  assign o_class = queue_valid ? head : early_class;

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_push |-> !full);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(late_r[LAST] && early_ok));

  a_late_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) late_r[LAST] |-> push_r[LAST]);

  // Carry each early class along the stages and check it against the late compare, which
  // meets the bounds of the handshake cycle's configuration
  burst_class_t [LAST:1] given_r;

  always_ff @(posedge i_clk) begin
    given_r[1] <= early_class;
    for (int unsigned s = 2; s <= LAST; s++) begin
      given_r[s] <= given_r[s-1];
    end
  end

  a_early_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push_r[LAST] && !late_r[LAST] |-> given_r[LAST] == late);
`endif

endmodule
