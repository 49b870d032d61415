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

  // Slice wires: drive flops out, a returned input-buffer credit in
  output logic      [MAX_SLICES-1:0] o_valid,
  output line_req_t [MAX_SLICES-1:0] o_req,
  input  logic      [MAX_SLICES-1:0] i_credit,

  output logic o_idle
);

  localparam int unsigned REQ_W = $bits(line_req_t);

  logic      [MAX_SLICES-1:0][NUM_PORTS-1:0] request;
  logic      [MAX_SLICES-1:0][NUM_PORTS-1:0] grant;
  logic      [MAX_SLICES-1:0]                request_any;
  logic      [MAX_SLICES-1:0]                slice_ready;
  line_req_t [MAX_SLICES-1:0]                slice_in;
  logic      [MAX_SLICES-1:0][    REQ_W-1:0] slice_out;
  logic      [MAX_SLICES-1:0]                slice_idle;

  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_slice
    // Collect the ports that target this slice while it has a free input entry
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign request[s][p] = i_valid[p] && i_slice[p] == slice_t'(s) && slice_ready[s];
    end

    // Pick one port a cycle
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

    always_comb begin
      slice_in[s] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        slice_in[s] = slice_in[s] | (grant[s][p] ? i_req[p] : '0);
      end
    end

    // Drive the slice's wire from a flop, on the slice's input-buffer credits
    pt_credit_tx #(
      .WIDTH  (REQ_W),
      .CREDITS(REQ_CREDITS)
    ) u_tx (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (request_any[s]),
      .o_ready (slice_ready[s]),
      .i_data  (slice_in[s]),
      .o_valid (o_valid[s]),
      .o_data  (slice_out[s]),
      .i_credit(i_credit[s]),
      .o_idle  (slice_idle[s])
    );

    assign o_req[s] = slice_out[s];
  end

  // Tell each port whether its request was taken
  always_comb begin
    o_ready = '0;
    for (int s = 0; s < MAX_SLICES; s++) begin
      o_ready = o_ready | grant[s];
    end
  end

  assign o_idle = &slice_idle;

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
    // A grant always has a credit behind it
    a_grant_has_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) request_any[s] |-> slice_ready[s]);

    a_no_wire_in_reset :
    assert property (@(posedge i_clk) !i_rst_n |=> !o_valid[s]);
  end
`endif

endmodule
