// Set-cooperation package

package pt_sc_pkg;
  import pt_pkg::*;

  // Cycles a retention queue entry waits after MRES_RETRY before it selects again
  localparam int unsigned RETQ_BACKOFF_CYCLES = 8;
  localparam int unsigned RETQ_BACKOFF_W = $clog2(RETQ_BACKOFF_CYCLES);

  // Sweep geometry
  localparam int unsigned SCAN_CYCLES = NUM_SETS / SCAN_PER_CYCLE;
  localparam int unsigned SCAN_IDX_W = $clog2(SCAN_CYCLES);
  localparam int unsigned LANE_W = $clog2(SCAN_PER_CYCLE);
  localparam int unsigned RANK_W = $clog2(SCAN_PER_CYCLE);

  // A set seen by the sweep: the pressure it was ranked by and its pressure now
  typedef struct packed {
    pressure_t scan_p;
    pressure_t cur_p;
    set_t      set;
  } sweep_entry_t;

  // Retention queue entry states
  typedef enum logic [2:0] {
    RQ_FREE         = 3'd0,
    RQ_SELECT       = 3'd1,
    RQ_SELECT_WAIT  = 3'd2,
    RQ_BACKOFF      = 3'd3,
    RQ_INSTALL      = 3'd4,
    RQ_INSTALL_WAIT = 3'd5,
    RQ_EVICT        = 3'd6
  } retq_state_e;

  // Saturating pressure step
  function automatic pressure_t pressure_step(input pressure_t p, input logic up);
    pressure_t result;
    result = p;
    if (up && (p != '1)) begin
      result = p + 1'b1;
    end else if (!up && (p != '0)) begin
      result = p - 1'b1;
    end
    return result;
  endfunction

  // Take the counter value of a pending update for a tracked copy of set's counter
  function automatic pressure_t pressure_follow(input pressure_t p, input set_t set,
                                                input logic pend_valid, input set_t pend_set,
                                                input pressure_t pend_p);
    return (pend_valid && (pend_set == set)) ? pend_p : p;
  endfunction

  // Compare a pressure with a threshold held in 1/64 steps
  function automatic logic p64_below(input pressure_t p, input logic [THRESH_W-1:0] thresh);
    return {p, ALPHA_W'(0)} < thresh;
  endfunction

  function automatic logic p64_above(input pressure_t p, input logic [THRESH_W-1:0] thresh);
    return {p, ALPHA_W'(0)} > thresh;
  endfunction

  // Find whether dest is the destination of a valid slot of row
  function automatic logic sct_has_dest(input sct_row_t row, input set_t dest);
    logic found;
    found = 1'b0;
    for (int k = 0; k < SCT_K; k++) begin
      found |= row[k].valid && (row[k].dest == dest);
    end
    return found;
  endfunction

  // Mark the slots that may take new retentions under limit
  function automatic logic [SCT_K-1:0] sct_open_slots(input logic [2:0] limit);
    logic [SCT_K-1:0] open;
    for (int k = 0; k < SCT_K; k++) begin
      open[k] = 3'(k) < limit;
    end
    return open;
  endfunction

  // Add one retained line to slot of a row, creating the pointer to dest when new_ptr is set.
  // An increment also sets valid, so that a pointer whose count reached zero in the same
  // read-modify-write as this increment stays valid with its destination.
  function automatic sct_row_t sct_inc(input sct_row_t row, input logic [SCT_SLOT_W-1:0] slot,
                                       input logic new_ptr, input set_t dest);
    sct_row_t result;
    result             = row;
    result[slot].valid = 1'b1;
    if (new_ptr) begin
      result[slot].dest  = dest;
      result[slot].count = sct_count_t'(1);
    end else begin
      result[slot].count = row[slot].count + 1'b1;
    end
    return result;
  endfunction

  // Remove one retained line held in dest; the pointer is freed when its count reaches zero
  function automatic sct_row_t sct_dec(input sct_row_t row, input set_t dest);
    sct_row_t result;
    result = row;
    for (int k = 0; k < SCT_K; k++) begin
      if (row[k].valid && (row[k].dest == dest)) begin
        result[k].count = (row[k].count == '0) ? '0 : row[k].count - 1'b1;
        result[k].valid = row[k].count > sct_count_t'(1);
      end
    end
    return result;
  endfunction

  // Apply a decrement and an increment that meet in one read-modify-write. The increment is
  // applied first, so that a pointer at count one that is both decremented and picked by
  // the increment ends at count one and stays valid.
  function automatic sct_row_t sct_update(
      input sct_row_t row, input logic inc, input logic [SCT_SLOT_W-1:0] slot, input logic new_ptr,
      input set_t inc_dest, input logic dec, input set_t dec_dest);
    sct_row_t result;
    result = inc ? sct_inc(row, slot, new_ptr, inc_dest) : row;
    result = dec ? sct_dec(result, dec_dest) : result;
    return result;
  endfunction

endpackage
