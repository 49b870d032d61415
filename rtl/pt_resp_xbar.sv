// Response crossbar

module pt_resp_xbar
  import pt_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Slice wires: the slices' drive flops in, a credit flop for every entry taken out
  input  logic     [MAX_SLICES-1:0] i_rd_valid,
  input  rd_resp_t [MAX_SLICES-1:0] i_rd,
  output logic     [MAX_SLICES-1:0] o_rd_credit,
  input  logic     [MAX_SLICES-1:0] i_wack_valid,
  input  wr_ack_t  [MAX_SLICES-1:0] i_wack,
  output logic     [MAX_SLICES-1:0] o_wack_credit,

  // Ports, never back-pressured
  output logic     [NUM_PORTS-1:0] o_rd_valid,
  output rd_resp_t [NUM_PORTS-1:0] o_rd,
  output logic     [NUM_PORTS-1:0] o_wack_valid,
  output wr_ack_t  [NUM_PORTS-1:0] o_wack,

  output logic o_idle
);

  localparam int unsigned RD_W = $bits(rd_resp_t);
  localparam int unsigned WACK_W = $bits(wr_ack_t);

  // Capture buffers, one pair a slice
  logic     [MAX_SLICES-1:0]                 rd_head_valid;
  logic     [MAX_SLICES-1:0][      RD_W-1:0] rd_head_bits;
  rd_resp_t [MAX_SLICES-1:0]                 rd_head;
  logic     [MAX_SLICES-1:0]                 rd_pop;
  logic     [MAX_SLICES-1:0]                 rd_empty;
  logic     [MAX_SLICES-1:0]                 wack_head_valid;
  logic     [MAX_SLICES-1:0][    WACK_W-1:0] wack_head_bits;
  wr_ack_t  [MAX_SLICES-1:0]                 wack_head;
  logic     [MAX_SLICES-1:0]                 wack_pop;
  logic     [MAX_SLICES-1:0]                 wack_empty;

  // Arbitration among the heads
  logic     [ NUM_PORTS-1:0][MAX_SLICES-1:0] rd_request;
  logic     [ NUM_PORTS-1:0][MAX_SLICES-1:0] rd_grant;
  logic     [ NUM_PORTS-1:0][MAX_SLICES-1:0] rd_block_r;
  logic     [ NUM_PORTS-1:0][MAX_SLICES-1:0] wack_request;
  logic     [ NUM_PORTS-1:0][MAX_SLICES-1:0] wack_grant;
  logic     [ NUM_PORTS-1:0]                 rd_any;
  logic     [ NUM_PORTS-1:0]                 wack_any;
  rd_resp_t [ NUM_PORTS-1:0]                 rd_pick;
  wr_ack_t  [ NUM_PORTS-1:0]                 wack_pick;

  // Capture every slice's halves and acks straight into buffers of their own
  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_buffer
    pt_credit_fifo #(
      .WIDTH(RD_W),
      .DEPTH(RD_CREDITS)
    ) u_rd_buf (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_rd_valid[s]),
      .i_data  (i_rd[s]),
      .o_credit(o_rd_credit[s]),
      .o_valid (rd_head_valid[s]),
      .o_data  (rd_head_bits[s]),
      .i_pop   (rd_pop[s]),
      .o_empty (rd_empty[s])
    );

    pt_credit_fifo #(
      .WIDTH(WACK_W),
      .DEPTH(WACK_CREDITS)
    ) u_wack_buf (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_wack_valid[s]),
      .i_data  (i_wack[s]),
      .o_credit(o_wack_credit[s]),
      .o_valid (wack_head_valid[s]),
      .o_data  (wack_head_bits[s]),
      .i_pop   (wack_pop[s]),
      .o_empty (wack_empty[s])
    );

    assign rd_head[s]   = rd_resp_t'(rd_head_bits[s]);
    assign wack_head[s] = wr_ack_t'(wack_head_bits[s]);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    // Collect the buffer heads for this port
    for (genvar s = 0; s < MAX_SLICES; s++) begin : g_slice
      assign rd_request[p][s] = rd_head_valid[s] && rd_head[s].port == port_t'(p) &&
          !rd_block_r[p][s];
      assign wack_request[p][s] = wack_head_valid[s] && wack_head[s].port == port_t'(p);
    end

    // Pick one read half and one write ack a cycle
    pt_rr_arb #(
      .N(MAX_SLICES)
    ) u_rd_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (rd_request[p]),
      .i_advance(1'b1),
      .o_grant  (rd_grant[p]),
      .o_any    (rd_any[p])
    );

    pt_rr_arb #(
      .N(MAX_SLICES)
    ) u_wack_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (wack_request[p]),
      .i_advance(1'b1),
      .o_grant  (wack_grant[p]),
      .o_any    (wack_any[p])
    );

    always_comb begin
      rd_pick[p]   = '0;
      wack_pick[p] = '0;
      for (int s = 0; s < MAX_SLICES; s++) begin
        rd_pick[p]   = rd_pick[p] | (rd_grant[p][s] ? rd_head[s] : '0);
        wack_pick[p] = wack_pick[p] | (wack_grant[p][s] ? wack_head[s] : '0);
      end
    end

    // Keep the port for the slice that sent a line's first half, for one cycle, so that the
    // second half follows it. With round robin alone another slice's half can come between,
    // which delays the upper half of a burst's first line by a cycle. The mask is registered
    // to keep it off the grant path, and it is not renewed in a masked cycle.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_block_r[p] <= '0;
      end else if (rd_any[p] && !rd_pick[p].half && rd_block_r[p] == '0) begin
        rd_block_r[p] <= ~rd_grant[p];
      end else begin
        rd_block_r[p] <= '0;
      end
    end
  end

  // Pop every granted head; a head names one port, so one grant at most takes it
  always_comb begin
    rd_pop   = '0;
    wack_pop = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_pop   = rd_pop | rd_grant[p];
      wack_pop = wack_pop | wack_grant[p];
    end
  end

  // Feed the ports straight from the arbitration; the capture buffers take the place of an
  // output register
  assign o_rd_valid   = rd_any;
  assign o_rd         = rd_pick;
  assign o_wack_valid = wack_any;
  assign o_wack       = wack_pick;

  assign o_idle       = &rd_empty && &wack_empty;

`ifndef SYNTHESIS
  // A slice whose line's second half is at its head right after an unmasked grant of the
  // first half gets the port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    for (genvar s = 0; s < MAX_SLICES; s++) begin : g_second
      a_rd_second_follows :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          rd_grant[p][s] && !rd_head[s].half && rd_block_r[p] == '0 ##1
          rd_head_valid[s] && rd_head[s].port == port_t'(p) && rd_head[s].half |->
          rd_grant[p][s]);
    end

    a_rd_one_slice :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rd_grant[p]));
  end

  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_check
    a_rd_port_exists :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rd_head_valid[s] |-> rd_head[s].port < port_t'(NUM_PORTS));

    a_wack_port_exists :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wack_head_valid[s] |-> wack_head[s].port < port_t'(NUM_PORTS));

    a_no_credit_in_reset :
    assert property (@(posedge i_clk) !i_rst_n |=> !o_rd_credit[s] && !o_wack_credit[s]);
  end
`endif

endmodule
