// Error log and error counts

module pt_err_log
  import pt_pkg::*;
  import pt_regs_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Reports and corrected words
  /* verilator lint_off UNUSEDSIGNAL */
  input logic     [MAX_SLICES-1:0][SLICE_ERR_SRC-1:0] i_slice_err_valid,
  input err_rep_t [MAX_SLICES-1:0][SLICE_ERR_SRC-1:0] i_slice_err,
  input logic     [MAX_SLICES-1:0][  CORRECTED_W-1:0] i_corrected,
  input logic                                         i_mem_err_valid,
  input err_rep_t                                     i_mem_err,
  /* verilator lint_on UNUSEDSIGNAL */

  // Register writes
  input logic i_clear_valid,
  input logic i_clear_overflow,
  input logic i_clear_counts,

  // Log, counts and the interrupt event
  output logic                       o_valid,
  output logic                       o_overflow,
  output err_rep_t                   o_entry,
  output logic     [ERR_COUNT_W-1:0] o_corrected,
  output logic     [ERR_COUNT_W-1:0] o_uncorrectable,
  output logic                       o_irq
);

  localparam logic [ERR_COUNT_W-1:0] COUNT_MAX = '1;

  logic     [ MAX_SLICES-1:0][SLICE_ERR_SRC-1:0] slice_valid_r;
  err_rep_t [ MAX_SLICES-1:0][SLICE_ERR_SRC-1:0] slice_err_r;
  logic                                          mem_valid_r;
  err_rep_t                                      mem_err_r;
  logic     [ MAX_SLICES-1:0][  CORRECTED_W-1:0] corrected_r;

  logic     [NUM_ERR_SRC-1:0]                    src_valid;
  err_rep_t [NUM_ERR_SRC-1:0]                    src;
  logic     [NUM_ERR_SRC-1:0][  ERR_WORDS_W-1:0] src_words;

  logic     [NUM_ERR_SRC-1:0]                    first;
  logic                                          any;
  logic                                          several;
  err_rep_t                                      winner;
  logic                                          held;
  logic     [  ERR_INC_W-1:0]                    ue_inc;
  logic     [  ERR_INC_W-1:0]                    corrected_inc;

  logic                                          valid_r;
  logic                                          overflow_r;
  err_rep_t                                      entry_r;
  logic     [  ERR_INC_W-1:0]                    ue_inc_r;
  logic     [  ERR_INC_W-1:0]                    corrected_inc_r;
  logic     [ERR_COUNT_W-1:0]                    corrected_count_r;
  logic     [ERR_COUNT_W-1:0]                    ue_count_r;

  // Capture every report where it arrives, because the slices' wires come from the corners
  // of the block and run straight into these flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slice_valid_r <= '0;
      mem_valid_r   <= 1'b0;
      corrected_r   <= '0;
    end else begin
      slice_valid_r <= i_slice_err_valid;
      mem_valid_r   <= i_mem_err_valid;
      corrected_r   <= i_corrected;
    end
  end

  always_ff @(posedge i_clk) begin
    slice_err_r <= i_slice_err;
    mem_err_r   <= i_mem_err;
  end

  // Number the sources: slice s source k is 4s + k, the memory port last. A slice's
  // reports take their slice from the source. A data report carries its number of
  // uncorrectable words, minus one, in its slice field.
  always_comb begin
    for (int unsigned s = 0; s < MAX_SLICES; s++) begin
      for (int unsigned k = 0; k < SLICE_ERR_SRC; k++) begin
        src_valid[SLICE_ERR_SRC*s+k] = slice_valid_r[s][k];
        src[SLICE_ERR_SRC*s+k]       = slice_err_r[s][k];
        src[SLICE_ERR_SRC*s+k].slice = slice_t'(s);
        src_words[SLICE_ERR_SRC*s+k] = ERR_WORDS_W'(1);
      end
      for (int unsigned k = ERR_SRC_DATA; k <= ERR_SRC_DATA_YOUNG; k++) begin
        src_words[SLICE_ERR_SRC*s+k] = ERR_WORDS_W'(slice_err_r[s][k].slice) + ERR_WORDS_W'(1);
      end
    end
    src_valid[ERR_SRC_MEM] = mem_valid_r;
    src[ERR_SRC_MEM]       = mem_err_r;
    src_words[ERR_SRC_MEM] = ERR_WORDS_W'(1);
  end

  // Pick the lowest source of the cycle
  assign first   = src_valid & (~src_valid + NUM_ERR_SRC'(1));
  assign any     = src_valid != '0;
  assign several = (src_valid & (src_valid - NUM_ERR_SRC'(1))) != '0;

  always_comb begin
    winner = '0;
    for (int unsigned i = 0; i < NUM_ERR_SRC; i++) begin
      winner = winner | (src[i] & {$bits(err_rep_t) {first[i]}});
    end
  end

  // Sum the words of the cycle
  always_comb begin
    ue_inc        = '0;
    corrected_inc = '0;
    for (int unsigned i = 0; i < NUM_ERR_SRC; i++) begin
      if (src_valid[i]) ue_inc = ue_inc + ERR_INC_W'(src_words[i]);
    end
    for (int unsigned s = 0; s < MAX_SLICES; s++) begin
      corrected_inc = corrected_inc + ERR_INC_W'(corrected_r[s]);
    end
  end

  // Log the first error. A clear in the same cycle goes first, so the new error is logged.
  assign held = valid_r && !i_clear_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= 1'b0;
      overflow_r <= 1'b0;
    end else begin
      valid_r    <= held || any;
      overflow_r <= (overflow_r && !i_clear_overflow) || (any && (held || several));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_r <= '0;
    end else if (any && !held) begin
      entry_r <= winner;
    end
  end

  // Count, saturating. A clear drops the words still on their way to the counts.
  function automatic logic [ERR_COUNT_W-1:0] add_saturate(input logic [ERR_COUNT_W-1:0] count,
                                                          input logic [ERR_INC_W-1:0] inc);
    logic [ERR_COUNT_W:0] sum;
    sum = {1'b0, count} + (ERR_COUNT_W + 1)'(inc);
    return sum[ERR_COUNT_W] ? COUNT_MAX : sum[ERR_COUNT_W-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ue_inc_r          <= '0;
      corrected_inc_r   <= '0;
      ue_count_r        <= '0;
      corrected_count_r <= '0;
    end else if (i_clear_counts) begin
      ue_inc_r          <= '0;
      corrected_inc_r   <= '0;
      ue_count_r        <= '0;
      corrected_count_r <= '0;
    end else begin
      ue_inc_r          <= ue_inc;
      corrected_inc_r   <= corrected_inc;
      ue_count_r        <= add_saturate(ue_count_r, ue_inc_r);
      corrected_count_r <= add_saturate(corrected_count_r, corrected_inc_r);
    end
  end

  assign o_valid         = valid_r;
  assign o_overflow      = overflow_r;
  assign o_entry         = entry_r;
  assign o_corrected     = corrected_count_r;
  assign o_uncorrectable = ue_count_r;
  assign o_irq           = any;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // Data reports come only from the data array
  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_check
    for (genvar k = ERR_SRC_DATA; k <= ERR_SRC_DATA_YOUNG; k++) begin : g_data
      a_data_kind :
      assert property (i_slice_err_valid[s][k] |-> i_slice_err[s][k].kind == ERR_DATA_UE);
    end
  end

  // The log changes only when it takes the first error after a clear
  a_log_held :
  assert property (held |=> valid_r && $stable(entry_r));

  a_log_from_report :
  assert property ($past(
      i_rst_n
  ) && !$past(
      valid_r
  ) && valid_r |-> $past(
      any
  ) && (entry_r == $past(
      winner
  )));

  a_valid_cleared_only_by_write :
  assert property ($past(
      i_rst_n
  ) && $past(
      valid_r
  ) && !valid_r |-> $past(
      i_clear_valid
  ) && !$past(
      any
  ));

  a_overflow_from_report :
  assert property ($past(i_rst_n) && !$past(overflow_r) && overflow_r |-> $past(any));

  a_winner_lowest :
  assert property (any |-> $onehot(first) && ((first - 1'b1) & src_valid) == '0);

  // Counts only grow until cleared, and stop at the top. Every check over one cycle starts
  // after a cycle out of reset, because a reset of one cycle clears the log in mid-traffic.
  a_ue_count_grows :
  assert property ($past(i_rst_n) && !$past(i_clear_counts) |-> ue_count_r >= $past(ue_count_r));

  a_corrected_count_grows :
  assert property ($past(
      i_rst_n
  ) && !$past(
      i_clear_counts
  ) |-> corrected_count_r >= $past(
      corrected_count_r
  ));

  a_ue_count_exact :
  assert property ($past(
      i_rst_n
  ) && !$past(
      i_clear_counts
  ) && ($past(
      ue_count_r
  ) <= COUNT_MAX - 64) |-> ue_count_r == $past(
      ue_count_r
  ) + ERR_COUNT_W'($past(
      ue_inc_r
  )));

  // Every report raises the interrupt
  a_irq_on_report :
  assert property (any |-> o_irq);
`endif

endmodule
