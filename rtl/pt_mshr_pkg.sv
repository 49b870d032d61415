// MSHR file types

package pt_mshr_pkg;

  import pt_pkg::*;

  // Target count, 0 to MSHR_TARGETS
  localparam int unsigned TCOUNT_W = $clog2(MSHR_TARGETS + 1);
  localparam int unsigned TARGET_W = $clog2(MSHR_TARGETS);

  // Cycles an entry waits after MRES_RETRY before it selects again
  localparam int unsigned BACKOFF_CYCLES = 8;
  localparam int unsigned BACKOFF_W = $clog2(BACKOFF_CYCLES);

  // Entry states. The spare codes are kept for the probing states of set cooperation.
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
    ST_DONE         = 4'd9
  } mshr_state_e;

  typedef logic [TCOUNT_W-1:0] tcount_t;
  typedef logic [NUM_MSHR-1:0] mshr_vec_t;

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

endpackage
