// MSHR answer engine

module pt_mshr_answer
  import pt_pkg::*;
  import pt_mshr_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Entries with answers due, and their targets
  input logic         [NUM_MSHR-1:0]                   i_ans_req,
  input logic         [NUM_MSHR-1:0]                   i_err,
  input tcount_t      [NUM_MSHR-1:0]                   i_num_targets,
  input mshr_target_t [NUM_MSHR-1:0][MSHR_TARGETS-1:0] i_targets,

  // Entries picked to answer, and entries whose last half is answered
  output logic [NUM_MSHR-1:0] o_ans_taken,
  output logic [NUM_MSHR-1:0] o_ans_done,

  // Fill-buffer line reads
  output logic        o_rd_req,
  output mshr_idx_t   o_rd_idx,
  input  logic        i_rd_grant,
  input  logic        i_line_valid,
  input  line_data_t  i_line_data,
  input  word_flags_t i_line_poison,

  // Read data for targets
  output logic     o_ret_valid,
  input  logic     i_ret_ready,
  output rd_resp_t o_ret
);

  localparam int unsigned HALF_WORDS = WORDS_PER_LINE / 2;

  logic         [    NUM_MSHR-1:0] ans_grant;
  logic                            ans_any;
  logic                            ans_pick_err;
  logic                            ret_load;
  logic                            ret_step;
  logic                            ret_last;
  logic                            ret_pick;
  logic                            ret_busy_r;
  logic                            ret_have_line_r;
  logic                            ret_reading_r;
  logic                            ret_err_r;
  logic         [    NUM_MSHR-1:0] ret_sel_r;
  mshr_idx_t                       ret_idx_r;
  logic         [    TARGET_W-1:0] ret_target_r;
  logic                            ret_half_r;
  tcount_t                         ret_count_r;
  tcount_t                         ans_count;
  mshr_target_t [MSHR_TARGETS-1:0] ret_targets;
  line_data_t                      ret_line_r;
  word_flags_t                     ret_poison_r;
  half_data_t                      half_data;
  half_flags_t                     half_poison;
  logic                            ret_valid_r;
  rd_resp_t                        ret_r;

  // Answer one entry at a time, its targets in order, two halves each, from a copy of its
  // line. The entry is told it is done once its last half is in the answer register, so it
  // may be freed with that half still waiting there.
  assign ret_load = !ret_valid_r || i_ret_ready;
  assign ret_step = ret_busy_r && (ret_have_line_r || i_line_valid) && ret_load;
  assign ret_last = ret_half_r && (tcount_t'(ret_target_r) == ret_count_r - 1'b1);
  assign ret_pick = !ret_busy_r || (ret_step && ret_last);

  pt_rr_arb #(
    .N(NUM_MSHR)
  ) u_ans_arb (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_req    (i_ans_req),
    .i_advance(ret_pick),
    .o_grant  (ans_grant),
    .o_any    (ans_any)
  );

  assign o_ans_taken  = ret_pick ? ans_grant : '0;
  assign o_ans_done   = (ret_step && ret_last) ? ret_sel_r : '0;
  assign ans_pick_err = |(ans_grant & i_err);

  always_comb begin
    ans_count = '0;
    for (int e = 0; e < NUM_MSHR; e++) begin
      if (ans_grant[e]) ans_count |= i_num_targets[e];
    end
  end

  // An erroneous entry answers with zero data, so it needs no line read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_busy_r      <= 1'b0;
      ret_have_line_r <= 1'b0;
      ret_reading_r   <= 1'b0;
      ret_err_r       <= 1'b0;
      ret_sel_r       <= '0;
      ret_idx_r       <= '0;
      ret_target_r    <= '0;
      ret_half_r      <= 1'b0;
      ret_count_r     <= '0;
    end else if (ret_pick) begin
      ret_busy_r      <= ans_any;
      ret_have_line_r <= ans_pick_err;
      ret_reading_r   <= 1'b0;
      ret_err_r       <= ans_pick_err;
      ret_sel_r       <= ans_grant;
      ret_idx_r       <= onehot_index(ans_grant);
      ret_target_r    <= '0;
      ret_half_r      <= 1'b0;
      ret_count_r     <= ans_count;
    end else begin
      if (i_rd_grant) ret_reading_r <= 1'b1;
      if (i_line_valid) begin
        ret_reading_r   <= 1'b0;
        ret_have_line_r <= 1'b1;
      end
      if (ret_step) begin
        ret_half_r <= !ret_half_r;
        if (ret_half_r) ret_target_r <= ret_target_r + 1'b1;
      end
    end
  end

  assign o_rd_req = ret_busy_r && !ret_have_line_r && !ret_reading_r;
  assign o_rd_idx = ret_idx_r;

  always_ff @(posedge i_clk) begin
    if (i_line_valid) begin
      ret_line_r   <= i_line_data;
      ret_poison_r <= i_line_poison;
    end
  end

  // Read the answering entry's targets
  always_comb begin
    ret_targets = '0;
    for (int e = 0; e < NUM_MSHR; e++) begin
      if (ret_sel_r[e]) ret_targets |= i_targets[e];
    end
  end

  // Send the first half straight from the fill buffer when the answer register is free
  assign half_data = ret_have_line_r ? ret_line_r[ret_half_r*HALF_W+:HALF_W] :
                                       i_line_data[0+:HALF_W];
  assign half_poison = ret_have_line_r ? ret_poison_r[ret_half_r*HALF_WORDS+:HALF_WORDS] :
                                         i_line_poison[0+:HALF_WORDS];

  // Load the answer register. An erroneous entry answers with zero data on every beat.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= 1'b0;
    end else if (ret_step) begin
      ret_valid_r <= 1'b1;
    end else if (i_ret_ready) begin
      ret_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ret_step) begin
      ret_r.port <= ret_targets[ret_target_r].port;
      ret_r.slot <= ret_targets[ret_target_r].slot;
      ret_r.half <= ret_half_r;
      ret_r.err  <= ret_err_r ? 2'b11 : {|half_poison[3:2], |half_poison[1:0]};
      ret_r.data <= ret_err_r ? '0 : half_data;
    end
  end

  assign o_ret_valid = ret_valid_r;
  assign o_ret       = ret_r;

`ifndef SYNTHESIS
  // Hold the answer until taken
  a_ret_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ret_valid && !i_ret_ready |=> o_ret_valid && $stable(
      o_ret
  ));
`endif

endmodule
