// SCT and state array forwarding proof harness

module sct_fwd_check
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic         i_clk,
  input logic         i_rst_n,
  input logic         i_read,
  input set_t         i_rset,
  input logic         i_write,
  input set_t         i_wset,
  input sct_row_t     i_wrow,
  input slice_state_t i_wstate
);

  sct_row_t     row;
  sct_row_t     ram_row;
  slice_state_t state;
  slice_state_t ram_state;
  set_t         chosen;
  logic         known_r = 1'b0;
  sct_row_t     last_row_r;
  slice_state_t last_state_r;
  logic         check_r;
  logic         check_known_r;
  sct_row_t     expect_row_r;
  slice_state_t expect_state_r;
  logic         started_r = 1'b0;

  pt_slice_sct u_sct (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_read   (i_read),
    .i_rset   (i_rset),
    .i_write  (i_write),
    .i_wset   (i_wset),
    .i_wrow   (i_wrow),
    .o_row    (row),
    .o_ram_row(ram_row)
  );

  pt_state_array u_state (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_read     (i_read),
    .i_rset     (i_rset),
    .i_write    (i_write),
    .i_wset     (i_wset),
    .i_wstate   (i_wstate),
    .o_state    (state),
    .o_ram_state(ram_state)
  );

  // Watch one set in every RAM, the same in all
  assign chosen = u_sct.u_ram.watch_addr;

  for (genvar g = 0; g < 4; g++) begin : g_watch
    always_comb begin
      assume (u_state.g_segment[g].u_ram.watch_addr == chosen[SET_W-3:0]);
    end
  end

  // Start in reset
  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Keep the last write to the chosen set
  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      known_r <= 1'b0;
    end else if (i_write && i_wset == chosen) begin
      known_r      <= 1'b1;
      last_row_r   <= i_wrow;
      last_state_r <= i_wstate;
    end
  end

  // A read of the chosen set returns, a cycle later, every write up to its own cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r <= 1'b0;
    end else begin
      check_r <= i_read && i_rset == chosen;
    end
    check_known_r  <= known_r || (i_write && i_wset == chosen);
    expect_row_r   <= (i_write && i_wset == chosen) ? i_wrow : last_row_r;
    expect_state_r <= (i_write && i_wset == chosen) ? i_wstate : last_state_r;
  end

  a_sct_forward :
  assert property (@(posedge i_clk) !i_rst_n || !check_r || !check_known_r || row == expect_row_r);
  a_state_forward :
  assert property (@(posedge i_clk)
      !i_rst_n || !check_r || !check_known_r || state == expect_state_r);

  // The watched words hold the last write, which makes the proof inductive
  a_sct_word :
  assert property (@(posedge i_clk) !known_r || u_sct.u_ram.watch_word == last_row_r);

  for (genvar g = 0; g < 4; g++) begin : g_word
    a_state_word :
    assert property (@(posedge i_clk) !known_r || chosen[SET_W-1-:2] != 2'(g) ||
        u_state.g_segment[g].u_ram.watch_word == last_state_r);
  end

  // The RAM word alone holds every write before the read cycle
  a_state_ram_word :
  assert property (@(posedge i_clk) !i_rst_n || !check_r || !check_known_r ||
      (u_state.fwd_valid_r || ram_state == expect_state_r));

endmodule
