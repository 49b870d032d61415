// MSHR fill buffers

module pt_mshr_fill_buf
  import pt_pkg::*;
  import pt_mshr_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Request bytes from P3
  input logic       i_wr_valid,
  input logic       i_wr_alloc,
  input mshr_idx_t  i_wr_idx,
  input line_mask_t i_wr_mask,
  input line_data_t i_wr_data,

  // Memory fill beats
  input logic       i_fill_valid,
  input mshr_idx_t  i_fill_idx,
  input logic       i_fill_beat,
  input half_data_t i_fill_data,

  // Half read for answers
  input  logic       [        NUM_MSHR-1:0] i_half_sel,
  input  logic                              i_half,
  output half_data_t                        o_half_data,
  output logic       [WORDS_PER_LINE/2-1:0] o_half_poison,

  // Line read for passes and write-backs
  input  logic        [NUM_MSHR-1:0] i_line_sel,
  output line_data_t                 o_line_data,
  output line_mask_t                 o_line_mask,
  output word_flags_t                o_line_poison
);

  localparam int unsigned HALF_BYTES = LINE_BYTES / 2;
  localparam int unsigned WORD_BYTES = LINE_BYTES / WORDS_PER_LINE;
  localparam int unsigned HALF_WORDS = WORDS_PER_LINE / 2;

  logic                       wr_valid_r;
  logic                       wr_alloc_r;
  logic        [NUM_MSHR-1:0] wr_sel_r;
  line_mask_t                 wr_mask_r;
  line_data_t                 wr_data_r;
  word_flags_t                wr_words;
  logic                       fill_valid_r;
  logic        [NUM_MSHR-1:0] fill_sel_r;
  logic                       fill_beat_r;
  half_data_t                 fill_data_r;
  logic        [NUM_MSHR-1:0] wr_hit;
  logic        [NUM_MSHR-1:0] fill_hit;
  line_data_t                 data_r       [NUM_MSHR];
  line_mask_t                 mask_r       [NUM_MSHR];
  word_flags_t                poison_r     [NUM_MSHR];

  // Register both write sources with their entry decoded
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r   <= 1'b0;
      fill_valid_r <= 1'b0;
    end else begin
      wr_valid_r   <= i_wr_valid;
      fill_valid_r <= i_fill_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      wr_alloc_r <= i_wr_alloc;
      wr_sel_r   <= index_onehot(i_wr_idx);
      wr_mask_r  <= i_wr_mask;
      wr_data_r  <= i_wr_data;
    end
    if (i_fill_valid) begin
      fill_sel_r  <= index_onehot(i_fill_idx);
      fill_beat_r <= i_fill_beat;
      fill_data_r <= i_fill_data;
    end
  end

  // Find words the write covers whole
  always_comb begin
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      wr_words[w] = &wr_mask_r[w*WORD_BYTES+:WORD_BYTES];
    end
  end

  // Merge bytes: request bytes win, and fill bytes land only where no request byte is
  always_comb begin
    for (int e = 0; e < NUM_MSHR; e++) begin
      wr_hit[e]   = wr_valid_r && wr_sel_r[e];
      fill_hit[e] = fill_valid_r && fill_sel_r[e];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_MSHR; e++) begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (wr_hit[e] && wr_mask_r[b]) begin
          data_r[e][b*8+:8] <= wr_data_r[b*8+:8];
        end else if (fill_hit[e] && (fill_beat_r == (b >= HALF_BYTES)) && !mask_r[e][b]) begin
          data_r[e][b*8+:8] <= fill_data_r[(b%HALF_BYTES)*8+:8];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < NUM_MSHR; e++) begin
        mask_r[e]   <= '0;
        poison_r[e] <= '0;
      end
    end else begin
      for (int e = 0; e < NUM_MSHR; e++) begin
        if (wr_hit[e]) begin
          mask_r[e]   <= (wr_alloc_r ? '0 : mask_r[e]) | wr_mask_r;
          poison_r[e] <= (wr_alloc_r ? '0 : poison_r[e]) & ~wr_words;
        end
      end
    end
  end

  // Select one entry's half and one entry's line
  always_comb begin
    o_half_data   = '0;
    o_half_poison = '0;
    o_line_data   = '0;
    o_line_mask   = '0;
    o_line_poison = '0;
    for (int e = 0; e < NUM_MSHR; e++) begin
      if (i_half_sel[e]) begin
        o_half_data |= data_r[e][i_half*HALF_W+:HALF_W];
        o_half_poison |= poison_r[e][i_half*HALF_WORDS+:HALF_WORDS];
      end
      if (i_line_sel[e]) begin
        o_line_data |= data_r[e];
        o_line_mask |= mask_r[e];
        o_line_poison |= poison_r[e];
      end
    end
  end

`ifndef SYNTHESIS
  a_half_sel_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_half_sel));
  a_line_sel_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_line_sel));
`endif

endmodule
