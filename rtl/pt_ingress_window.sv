// Ingress window bounds

module pt_ingress_window
  import pt_pkg::*;
  import pt_ingress_pkg::*;
#(
  parameter int unsigned PORT_ID = 0
) (
  input  logic          i_clk,
  input  logic          i_rst_n,
  // Only the CAR and stash fields are read here
  // verilator lint_off UNUSEDSIGNAL
  input  cfg_t          i_cfg,
  // verilator lint_on UNUSEDSIGNAL
  output car_bounds_t   o_car,
  output stash_bounds_t o_stash,
  output stash_layout_t o_layout,

  // The bounds of the previous cycle were formed from that cycle's own configuration
  output logic o_car_steady,
  output logic o_stash_steady
);

  localparam bit STASH_PORT = PORT_ID >= 1 && PORT_ID <= STASH_PORTS;
  localparam int unsigned WINDOW = STASH_PORT ? PORT_ID - 1 : 0;

  stash_win_t                    window;
  logic                          car_live_r;
  logic          [  CAR_G_W-1:0] car_base_r;
  logic          [  CAR_G_W-1:0] car_size_r;
  logic                          stash_enable_r;
  logic          [STASH_G_W-1:0] stash_base_r;
  logic          [  STASH_G_W:0] stash_span;
  logic          [  STASH_G_W:0] stash_span_r;
  stash_layout_t                 layout_r;
  logic                          car_same;
  logic                          car_same_r;
  logic                          stash_same;
  logic                          stash_same_r;

  // Register the bounds in WINDOW_STAGES stages, the operands and then their sum, so the
  // window compares start from flops. Every output holds the configuration of the cycle
  // WINDOW_STAGES before. pt_ingress_class compares a page at once when the configuration has
  // not changed since then, and otherwise delays the page to match.
  assign window     = i_cfg.stash[WINDOW];
  assign stash_span = (STASH_G_W + 1)'(window.num_bufs) << window.buf_size;

  // A CAR exit clears car_live one cycle after its register write completes, so a cycle counts
  // as live only while the next one is live as well. A burst accepted in the write's own cycle
  // then sees the window, and a burst accepted one cycle later does not.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      car_live_r     <= 1'b0;
      stash_enable_r <= 1'b0;
      o_car.live     <= 1'b0;
      o_stash.enable <= 1'b0;
    end else begin
      car_live_r     <= i_cfg.car_live;
      stash_enable_r <= STASH_PORT && window.enable;
      o_car.live     <= car_live_r && i_cfg.car_live;
      o_stash.enable <= stash_enable_r;
    end
  end

  always_ff @(posedge i_clk) begin
    car_base_r    <= i_cfg.car_base[ADDR_W-1:CAR_GRAIN_W];
    car_size_r    <= i_cfg.car_size[ADDR_W-1:CAR_GRAIN_W];
    stash_base_r  <= window.base[ADDR_W-1:STASH_GRAIN_W];
    stash_span_r  <= stash_span;
    o_car.base    <= car_base_r;
    o_car.limit   <= {1'b0, car_base_r} + {1'b0, car_size_r};
    o_stash.base  <= stash_base_r;
    o_stash.limit <= {1'b0, stash_base_r} + stash_span_r;
  end

  // Keep the buffer layout in step with the bounds
  always_ff @(posedge i_clk) begin
    layout_r.buf_size  <= window.buf_size;
    layout_r.hdr_lines <= window.hdr_lines;
    layout_r.part      <= window.part;
    o_layout           <= layout_r;
  end

  // Flag a steady configuration. When neither this cycle nor the one before brought a change,
  // the output stage already holds this cycle's bounds. The flags are registered, so the class
  // unit reads them in the cycle after the handshake.
  assign car_same = i_cfg.car_live == car_live_r &&
      i_cfg.car_base[ADDR_W-1:CAR_GRAIN_W] == car_base_r &&
      i_cfg.car_size[ADDR_W-1:CAR_GRAIN_W] == car_size_r;
  assign stash_same = !STASH_PORT || (window.enable == stash_enable_r &&
      window.base[ADDR_W-1:STASH_GRAIN_W] == stash_base_r && stash_span == stash_span_r &&
      window.buf_size == layout_r.buf_size && window.hdr_lines == layout_r.hdr_lines &&
      window.part == layout_r.part);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      car_same_r     <= 1'b0;
      stash_same_r   <= 1'b0;
      o_car_steady   <= 1'b0;
      o_stash_steady <= 1'b0;
    end else begin
      car_same_r     <= car_same;
      stash_same_r   <= stash_same;
      o_car_steady   <= car_same && car_same_r;
      o_stash_steady <= stash_same && stash_same_r;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (WINDOW_STAGES == 2)
    else $fatal(1, "pt_ingress_window: the bounds take two register stages");
  end

  a_car_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cfg.car_live |-> i_cfg.car_base[CAR_GRAIN_W-1:0] == '0 &&
      i_cfg.car_size[CAR_GRAIN_W-1:0] == '0);

  if (STASH_PORT) begin : g_stash_check
    a_stash_aligned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        window.enable |->
        (window.base & ((ADDR_W'(1) << (STASH_GRAIN_W + 32'(window.buf_size))) - 1'b1)) == '0);
  end
`endif

endmodule
