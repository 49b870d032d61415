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
  output logic          o_settled
);

  localparam bit STASH_PORT = PORT_ID >= 1 && PORT_ID <= STASH_PORTS;
  localparam int unsigned WINDOW = STASH_PORT ? PORT_ID - 1 : 0;

  typedef struct packed {
    logic               car_live;
    logic [CAR_G_W-1:0] car_base;
    logic [CAR_G_W-1:0] car_size;
    stash_win_t         window;
  } watch_t;

  stash_win_t                 window;
  watch_t                     watch;
  watch_t                     watch_r;
  logic                       changed_r;
  logic                       car_live_r;
  logic       [  CAR_G_W-1:0] car_base_r;
  logic       [  CAR_G_W-1:0] car_size_r;
  logic                       stash_enable_r;
  logic       [STASH_G_W-1:0] stash_base_r;
  logic       [  STASH_G_W:0] stash_span_r;

  // Register the bounds in two stages, the operands and then their sum, so the window compares
  // start from flops. A window change reaches bursts accepted two cycles later.
  assign window         = i_cfg.stash[WINDOW];

  // Hold the window checks for two cycles after any change of the window registers, so a burst
  // accepted after the register write completes is never checked against the old bounds
  assign watch.car_live = i_cfg.car_live;
  assign watch.car_base = i_cfg.car_base[ADDR_W-1:CAR_GRAIN_W];
  assign watch.car_size = i_cfg.car_size[ADDR_W-1:CAR_GRAIN_W];
  assign watch.window   = window;

  always_ff @(posedge i_clk) begin
    watch_r <= watch;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      changed_r <= 1'b1;
    end else begin
      changed_r <= watch != watch_r;
    end
  end

  assign o_settled = watch == watch_r && !changed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      car_live_r     <= 1'b0;
      stash_enable_r <= 1'b0;
      o_car.live     <= 1'b0;
      o_stash.enable <= 1'b0;
    end else begin
      car_live_r     <= i_cfg.car_live;
      stash_enable_r <= STASH_PORT && window.enable;
      o_car.live     <= car_live_r;
      o_stash.enable <= stash_enable_r;
    end
  end

  always_ff @(posedge i_clk) begin
    car_base_r         <= i_cfg.car_base[ADDR_W-1:CAR_GRAIN_W];
    car_size_r         <= i_cfg.car_size[ADDR_W-1:CAR_GRAIN_W];
    stash_base_r       <= window.base[ADDR_W-1:STASH_GRAIN_W];
    stash_span_r       <= (STASH_G_W + 1)'(window.num_bufs) << window.buf_size;
    o_car.base         <= car_base_r;
    o_car.limit        <= {1'b0, car_base_r} + {1'b0, car_size_r};
    o_stash.base       <= stash_base_r;
    o_stash.limit      <= {1'b0, stash_base_r} + stash_span_r;
    o_layout.buf_size  <= window.buf_size;
    o_layout.hdr_lines <= window.hdr_lines;
    o_layout.part      <= window.part;
  end

`ifndef SYNTHESIS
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
