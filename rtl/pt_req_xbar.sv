// Request crossbar

module pt_req_xbar
  import pt_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input  logic      [NUM_PORTS-1:0] i_valid,
  output logic      [NUM_PORTS-1:0] o_ready,
  input  line_req_t [NUM_PORTS-1:0] i_req,
  input  slice_t    [NUM_PORTS-1:0] i_slice,

  output logic      [MAX_SLICES-1:0] o_valid,
  input  logic      [MAX_SLICES-1:0] i_ready,
  output line_req_t [MAX_SLICES-1:0] o_req
);

  localparam int unsigned REQ_W = $bits(line_req_t);

  logic      [MAX_SLICES-1:0][NUM_PORTS-1:0] request;
  logic      [MAX_SLICES-1:0][NUM_PORTS-1:0] grant;
  logic      [MAX_SLICES-1:0]                request_any;
  logic      [MAX_SLICES-1:0]                slice_ready;
  logic      [MAX_SLICES-1:0]                slice_push;
  line_req_t [MAX_SLICES-1:0]                slice_in;
  logic      [MAX_SLICES-1:0][    REQ_W-1:0] slice_out;

  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_slice
    // Collect the ports that target this slice
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign request[s][p] = i_valid[p] && i_slice[p] == slice_t'(s);
    end

    // Pick one port a cycle while the output has room
    pt_rr_arb #(
      .N(NUM_PORTS)
    ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (request[s]),
      .i_advance(slice_ready[s]),
      .o_grant  (grant[s]),
      .o_any    (request_any[s])
    );

    assign slice_push[s] = slice_ready[s] && request_any[s];

    always_comb begin
      slice_in[s] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        slice_in[s] = slice_in[s] | (grant[s][p] ? i_req[p] : '0);
      end
    end

    // Register the slice's request
    pt_ingress_skid #(
      .WIDTH(REQ_W)
    ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(slice_push[s]),
      .o_ready(slice_ready[s]),
      .i_data (slice_in[s]),
      .o_valid(o_valid[s]),
      .i_ready(i_ready[s]),
      .o_data (slice_out[s])
    );

    assign o_req[s] = slice_out[s];
  end

  // Tell each port whether its request was taken
  always_comb begin
    o_ready = '0;
    for (int s = 0; s < MAX_SLICES; s++) begin
      if (slice_ready[s]) begin
        o_ready = o_ready | grant[s];
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check
    a_ready_needs_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready[p] |-> i_valid[p]);

    a_in_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid[p] && !o_ready[p] |=> i_valid[p] && $stable(
        {i_req[p], i_slice[p]}
    ));
  end

  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_out_check
    a_out_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_valid[s] && !i_ready[s] |=> o_valid[s] && $stable(
        o_req[s]
    ));
  end
`endif

endmodule
