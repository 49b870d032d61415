// Memory read issue

module pt_mem_rd_path
  import pt_pkg::*;
#(
  parameter int unsigned TABLE_DEPTH = 32
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_mem_ready,

  // Reads from the slices
  input  logic    [MAX_SLICES-1:0] i_rd_valid,
  output logic    [MAX_SLICES-1:0] o_rd_ready,
  input  mem_rd_t [MAX_SLICES-1:0] i_rd,

  // Outstanding-write table
  input logic       [TABLE_DEPTH-1:0] i_table_valid,
  input line_addr_t [TABLE_DEPTH-1:0] i_table_addr,

  // AR channel
  output logic                    o_ar_valid,
  input  logic                    i_ar_ready,
  output logic       [M_ID_W-1:0] o_ar_id,
  output line_addr_t              o_ar_addr,

  output logic o_idle
);

  localparam int unsigned INPUT_DEPTH = 2;
  localparam int unsigned ISSUE_DEPTH = 2;
  localparam int unsigned RD_W = $bits(mem_rd_t);

  typedef struct packed {
    slice_t     slice;
    mshr_idx_t  idx;
    line_addr_t addr;
  } ar_entry_t;

  localparam int unsigned AR_W = $bits(ar_entry_t);

  logic      [MAX_SLICES-1:0]                  head_valid;
  logic      [MAX_SLICES-1:0][       RD_W-1:0] head_bits;
  mem_rd_t   [MAX_SLICES-1:0]                  head;
  logic      [MAX_SLICES-1:0]                  input_full;
  logic      [MAX_SLICES-1:0]                  head_pop;
  logic      [MAX_SLICES-1:0][TABLE_DEPTH-1:0] head_match;
  logic      [MAX_SLICES-1:0]                  head_blocked;

  logic      [MAX_SLICES-1:0]                  park_valid_r;
  mem_rd_t   [MAX_SLICES-1:0]                  park_r;
  logic      [MAX_SLICES-1:0][TABLE_DEPTH-1:0] park_wait_r;
  logic      [MAX_SLICES-1:0]                  park_free;
  logic      [MAX_SLICES-1:0]                  park_take;
  logic      [MAX_SLICES-1:0]                  park_fill;

  logic      [MAX_SLICES-1:0]                  candidate;
  logic      [MAX_SLICES-1:0]                  grant;
  logic                                        issue_room;
  logic                                        issue_push;
  ar_entry_t                                   issue_in;
  logic      [      AR_W-1:0]                  issue_out_bits;
  ar_entry_t                                   issue_out;
  logic                                        issue_valid;
  logic                                        ar_hold_r;
  logic                                        issue_full;

  // Register each slice's requests
  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_input
    pt_fifo #(
      .DEPTH(INPUT_DEPTH),
      .WIDTH(RD_W)
    ) u_input (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_rd_valid[s] && o_rd_ready[s]),
      .i_data (i_rd[s]),
      .i_pop  (head_pop[s]),
      .o_data (head_bits[s]),
      .o_valid(head_valid[s]),
      .o_full (input_full[s])
    );

    assign head[s]       = mem_rd_t'(head_bits[s]);
    assign o_rd_ready[s] = !input_full[s];

    // Compare the head with written lines awaiting B
    for (genvar t = 0; t < TABLE_DEPTH; t++) begin : g_match
      assign head_match[s][t] = i_table_valid[t] && (i_table_addr[t] == head[s].addr);
    end

    assign head_blocked[s] = |head_match[s];

    // Release a parked read once every write it waited for has its B
    assign park_free[s]    = park_valid_r[s] && ((park_wait_r[s] & i_table_valid) == '0);
    assign park_fill[s]    = head_valid[s] && head_blocked[s] && !park_valid_r[s];

    // Parked read first, because it is older than the head
    assign candidate[s]    = park_free[s] || (head_valid[s] && !head_blocked[s]);
    assign park_take[s]    = grant[s] && park_free[s];
    assign head_pop[s]     = park_fill[s] || (grant[s] && !park_free[s]);
  end

  // Hold one blocked read per slice aside so that later reads keep flowing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_valid_r <= '0;
      park_wait_r  <= '0;
    end else begin
      for (int unsigned s = 0; s < MAX_SLICES; s++) begin
        if (park_fill[s]) begin
          park_valid_r[s] <= 1'b1;
          park_wait_r[s]  <= head_match[s];
        end else begin
          if (park_take[s]) begin
            park_valid_r[s] <= 1'b0;
          end
          park_wait_r[s] <= park_wait_r[s] & i_table_valid;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned s = 0; s < MAX_SLICES; s++) begin
      if (park_fill[s]) begin
        park_r[s] <= head[s];
      end
    end
  end

  // Arbitrate round-robin among slices
  assign issue_room = !issue_full;

  pt_rr_arb #(
    .N(MAX_SLICES)
  ) u_arb (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_req  (candidate & {MAX_SLICES{issue_room}}),
    .i_advance(issue_room),
    .o_grant  (grant),
    .o_any    (issue_push)
  );


  always_comb begin
    issue_in = '0;
    for (int unsigned s = 0; s < MAX_SLICES; s++) begin
      if (grant[s]) begin
        issue_in.slice = slice_t'(s);
        issue_in.idx   = park_free[s] ? park_r[s].idx : head[s].idx;
        issue_in.addr  = park_free[s] ? park_r[s].addr : head[s].addr;
      end
    end
  end

  // Queue reads for AR
  pt_fifo #(
    .DEPTH(ISSUE_DEPTH),
    .WIDTH(AR_W)
  ) u_issue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (issue_push),
    .i_data (issue_in),
    .i_pop  (o_ar_valid && i_ar_ready),
    .o_data (issue_out_bits),
    .o_valid(issue_valid),
    .o_full (issue_full)
  );

  // Keep an offered AR valid until it is taken, also when memory-ready falls
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_hold_r <= 1'b0;
    end else begin
      ar_hold_r <= o_ar_valid && !i_ar_ready;
    end
  end

  // Drive AR with ID {slice, MSHR}
  assign issue_out  = ar_entry_t'(issue_out_bits);
  assign o_ar_valid = issue_valid && (i_mem_ready || ar_hold_r);
  assign o_ar_id    = {issue_out.slice, issue_out.idx};
  assign o_ar_addr  = issue_out.addr;

  assign o_idle     = (head_valid == '0) && (park_valid_r == '0) && !issue_valid;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Parking and slice handshakes
  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_check
    a_park_only_when_blocked :
    assert property (park_fill[s] |-> !grant[s]);

    a_one_table_match :
    assert property ($onehot0(head_match[s]));

    a_rd_stable :
    assert property (i_rd_valid[s] && !o_rd_ready[s] |=> i_rd_valid[s] && $stable(i_rd[s]));
  end

  initial begin
    assert (SLICE_W + MSHR_W == M_ID_W)
    else $fatal(1, "pt_mem_rd_path: read ID must be {slice, MSHR}");
  end
`endif

endmodule
