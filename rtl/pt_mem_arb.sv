// Round-robin arbiter

module pt_mem_arb #(
  parameter int unsigned NUM_REQ = 4
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic [NUM_REQ-1:0] i_req,
  input  logic               i_take,
  output logic [NUM_REQ-1:0] o_grant
);

  localparam int unsigned IDX_W = (NUM_REQ > 1) ? $clog2(NUM_REQ) : 1;

  logic [  IDX_W-1:0] first_r;
  logic [  IDX_W-1:0] first_nxt;
  logic [  IDX_W-1:0] winner;
  logic               found;
  logic [NUM_REQ-1:0] upper_req;
  logic               upper_found;
  logic [  IDX_W-1:0] upper_winner;
  logic               lower_found;
  logic [  IDX_W-1:0] lower_winner;

  // Prefer the lowest request at or above the pointer, else the lowest one
  always_comb begin
    upper_found  = 1'b0;
    upper_winner = '0;
    lower_found  = 1'b0;
    lower_winner = '0;
    for (int unsigned index = 0; index < NUM_REQ; index++) begin
      upper_req[index] = i_req[index] && (IDX_W'(index) >= first_r);
      if (!upper_found && upper_req[index]) begin
        upper_found  = 1'b1;
        upper_winner = IDX_W'(index);
      end
      if (!lower_found && i_req[index]) begin
        lower_found  = 1'b1;
        lower_winner = IDX_W'(index);
      end
    end
    found   = lower_found;
    winner  = upper_found ? upper_winner : lower_winner;
    o_grant = '0;
    for (int unsigned index = 0; index < NUM_REQ; index++) begin
      o_grant[index] = found && (winner == IDX_W'(index));
    end
  end

  // Move the pointer past a taken grant
  always_comb begin
    first_nxt = first_r;
    if (i_take && found) begin
      first_nxt = (int'(winner) == NUM_REQ - 1) ? '0 : winner + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= '0;
    end else begin
      first_r <= first_nxt;
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Grant checks
  a_grant_onehot :
  assert property ($onehot0(o_grant));

  a_grant_requested :
  assert property ((o_grant & ~i_req) == '0);

  a_grant_when_requested :
  assert property (|i_req |-> |o_grant);

  a_pointer_range :
  assert property (int'(first_r) < NUM_REQ);
`endif

endmodule
