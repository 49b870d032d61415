// Response crossbar

module pt_resp_xbar
  import pt_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input  logic     [MAX_SLICES-1:0] i_rd_valid,
  output logic     [MAX_SLICES-1:0] o_rd_ready,
  input  rd_resp_t [MAX_SLICES-1:0] i_rd,
  input  logic     [MAX_SLICES-1:0] i_wack_valid,
  output logic     [MAX_SLICES-1:0] o_wack_ready,
  input  wr_ack_t  [MAX_SLICES-1:0] i_wack,

  output logic     [NUM_PORTS-1:0] o_rd_valid,
  output rd_resp_t [NUM_PORTS-1:0] o_rd,
  output logic     [NUM_PORTS-1:0] o_wack_valid,
  output wr_ack_t  [NUM_PORTS-1:0] o_wack
);

  logic     [NUM_PORTS-1:0][MAX_SLICES-1:0] rd_request;
  logic     [NUM_PORTS-1:0][MAX_SLICES-1:0] rd_grant;
  logic     [NUM_PORTS-1:0][MAX_SLICES-1:0] rd_block_r;
  logic     [NUM_PORTS-1:0][MAX_SLICES-1:0] wack_request;
  logic     [NUM_PORTS-1:0][MAX_SLICES-1:0] wack_grant;
  logic     [NUM_PORTS-1:0]                 rd_any;
  logic     [NUM_PORTS-1:0]                 wack_any;
  logic     [NUM_PORTS-1:0]                 rd_valid_r;
  rd_resp_t [NUM_PORTS-1:0]                 rd_r;
  logic     [NUM_PORTS-1:0]                 wack_valid_r;
  wr_ack_t  [NUM_PORTS-1:0]                 wack_r;
  rd_resp_t [NUM_PORTS-1:0]                 rd_pick;
  wr_ack_t  [NUM_PORTS-1:0]                 wack_pick;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    // Collect the slices answering this port
    for (genvar s = 0; s < MAX_SLICES; s++) begin : g_slice
      assign rd_request[p][s]   = i_rd_valid[s] && i_rd[s].port == port_t'(p) && !rd_block_r[p][s];
      assign wack_request[p][s] = i_wack_valid[s] && i_wack[s].port == port_t'(p);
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
        rd_pick[p]   = rd_pick[p] | (rd_grant[p][s] ? i_rd[s] : '0);
        wack_pick[p] = wack_pick[p] | (wack_grant[p][s] ? i_wack[s] : '0);
      end
    end

    // Keep the port for the slice that sent a line's first half, for one cycle, so that the
    // second half follows it. With round robin alone another slice's half can come between,
    // which delays the upper half of a burst's first line by a cycle. The mask is registered
    // to keep it off the ready path, and it is not renewed in a masked cycle.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_block_r[p] <= '0;
      end else if (rd_any[p] && !rd_pick[p].half && rd_block_r[p] == '0) begin
        rd_block_r[p] <= ~rd_grant[p];
      end else begin
        rd_block_r[p] <= '0;
      end
    end

    // Register the port's outputs
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_valid_r[p]   <= 1'b0;
        wack_valid_r[p] <= 1'b0;
      end else begin
        rd_valid_r[p]   <= rd_any[p];
        wack_valid_r[p] <= wack_any[p];
      end
    end

    always_ff @(posedge i_clk) begin
      if (rd_any[p]) begin
        rd_r[p] <= rd_pick[p];
      end
      if (wack_any[p]) begin
        wack_r[p] <= wack_pick[p];
      end
    end
  end

  // Hold a slice back only when it lost its port's arbitration
  always_comb begin
    o_rd_ready   = '0;
    o_wack_ready = '0;
    for (int s = 0; s < MAX_SLICES; s++) begin
      o_rd_ready[s]   = !i_rd_valid[s];
      o_wack_ready[s] = !i_wack_valid[s];
      for (int p = 0; p < NUM_PORTS; p++) begin
        o_rd_ready[s]   = o_rd_ready[s] | rd_grant[p][s];
        o_wack_ready[s] = o_wack_ready[s] | wack_grant[p][s];
      end
    end
  end

  assign o_rd_valid   = rd_valid_r;
  assign o_rd         = rd_r;
  assign o_wack_valid = wack_valid_r;
  assign o_wack       = wack_r;

`ifndef SYNTHESIS
  // A slice that offers a line's second half right after an unmasked grant of its first half
  // gets the port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    for (genvar s = 0; s < MAX_SLICES; s++) begin : g_second
      a_rd_second_follows :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          rd_grant[p][s] && !i_rd[s].half && rd_block_r[p] == '0 ##1
          i_rd_valid[s] && i_rd[s].port == port_t'(p) && i_rd[s].half |-> rd_grant[p][s]);
    end
  end

  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_check
    a_rd_port_exists :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_valid[s] |-> i_rd[s].port < port_t'(NUM_PORTS));

    a_wack_port_exists :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wack_valid[s] |-> i_wack[s].port < port_t'(NUM_PORTS));

    a_rd_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_valid[s] && !o_rd_ready[s] |=> i_rd_valid[s] && $stable(
        i_rd[s]
    ));

    a_wack_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wack_valid[s] && !o_wack_ready[s] |=> i_wack_valid[s] && $stable(
        i_wack[s]
    ));
  end
`endif

endmodule
