// MSHR file types

package pt_mshr_pkg;

  import pt_pkg::*;

  // Target count, 0 to MSHR_TARGETS
  localparam int unsigned TCOUNT_W = $clog2(MSHR_TARGETS + 1);
  localparam int unsigned TARGET_W = $clog2(MSHR_TARGETS);

  // Cycles an entry waits after MRES_RETRY before it selects again
  localparam int unsigned BACKOFF_CYCLES = 8;
  localparam int unsigned BACKOFF_W = $clog2(BACKOFF_CYCLES);

  // Forwarded halves follow their MCMD_FWD within this many cycles
  localparam int unsigned FWD_WAIT_MAX = 16;

  // A line read waits at most this many cycles for the fill buffer's read port
  localparam int unsigned READ_WAIT_MAX = 8;
  localparam int unsigned WAIT_W = 5;

  // Fill-buffer read clients
  localparam int unsigned NUM_READERS = 2;
  localparam int unsigned READER_PASS = 0;
  localparam int unsigned READER_ANSWER = 1;

  typedef enum logic [3:0] {
    ST_FREE         = 4'd0,
    ST_FILL         = 4'd1,
    ST_SELECT       = 4'd2,
    ST_SELECT_WAIT  = 4'd3,
    ST_BACKOFF      = 4'd4,
    ST_INSTALL      = 4'd5,
    ST_INSTALL_WAIT = 4'd6,
    ST_WB           = 4'd7,
    ST_WB_WAIT      = 4'd8,
    ST_DONE         = 4'd9,
    ST_PROBE        = 4'd10,
    ST_DISCARD      = 4'd11
  } mshr_state_e;

  typedef logic [TCOUNT_W-1:0] tcount_t;
  typedef logic [NUM_MSHR-1:0] mshr_vec_t;
  typedef logic [WORDS_PER_LINE/2-1:0] half_flags_t;

  // Read target: where the two halves of an answer go
  typedef struct packed {
    port_t            port;
    logic [ROB_W-1:0] slot;
  } mshr_target_t;

  // Decode an entry index
  function automatic mshr_vec_t index_onehot(input mshr_idx_t index);
    mshr_vec_t onehot;
    for (int e = 0; e < NUM_MSHR; e++) begin
      onehot[e] = index == mshr_idx_t'(e);
    end
    return onehot;
  endfunction

  // Encode a one-hot entry vector
  function automatic mshr_idx_t onehot_index(input mshr_vec_t onehot);
    mshr_idx_t index;
    index = '0;
    for (int e = 0; e < NUM_MSHR; e++) begin
      if (onehot[e]) index |= mshr_idx_t'(e);
    end
    return index;
  endfunction

  // Find the words a byte mask covers whole
  function automatic word_flags_t full_words(input line_mask_t mask);
    word_flags_t words;
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      words[w] = &mask[w*(LINE_BYTES/WORDS_PER_LINE)+:LINE_BYTES/WORDS_PER_LINE];
    end
    return words;
  endfunction

endpackage
