// Set walker package

package pt_walk_pkg;

  import pt_pkg::*;

  // Walk pacing
  localparam int unsigned WALK_BACKOFF = 8;
  localparam int unsigned WALK_BACKOFF_W = 4;
  localparam int unsigned WALK_START_SETTLE = 8;
  localparam int unsigned WALK_END_SETTLE = 16;
  localparam int unsigned WALK_SETTLE_W = 5;
  localparam int unsigned SET_COUNT_W = SET_W + 1;
  localparam int unsigned MEM_SETTLE = 2;

  // Bounds checked by assertions: busy or retry answers to one slot in a row, and the cycles
  // a poisoned-line slot stays in use
  localparam int unsigned WALK_TRIES_MAX = 255;
  localparam int unsigned POISON_LIFE_MAX = 4096;

  typedef logic [WALK_BACKOFF_W-1:0] backoff_t;

  // Way slot of the walker
  typedef enum logic [3:0] {
    SLOT_IDLE         = 4'd0,
    SLOT_HOLD         = 4'd1,
    SLOT_INSPECT      = 4'd2,
    SLOT_INSPECT_WAIT = 4'd3,
    SLOT_DECIDE       = 4'd4,
    SLOT_ACT_HOLD     = 4'd5,
    SLOT_ACT          = 4'd6,
    SLOT_ACT_WAIT     = 4'd7,
    SLOT_ACT_BACKOFF  = 4'd8,
    SLOT_BACKOFF      = 4'd9,
    SLOT_WB_WAIT      = 4'd10
  } slot_state_e;

  // Poisoned-line slot
  localparam int unsigned POISON_IDX_W = $clog2(POISON_SLOTS);
  localparam int unsigned POISON_COUNT_W = $clog2(POISON_SLOTS + 1);

  typedef logic [POISON_IDX_W-1:0] poison_idx_t;
  typedef logic [POISON_COUNT_W-1:0] poison_count_t;

  typedef enum logic [3:0] {
    POISON_IDLE         = 4'd0,
    POISON_WAIT         = 4'd1,
    POISON_HOLD         = 4'd2,
    POISON_INSPECT      = 4'd3,
    POISON_INSPECT_WAIT = 4'd4,
    POISON_DECIDE       = 4'd5,
    POISON_INVAL        = 4'd6,
    POISON_INVAL_WAIT   = 4'd7,
    POISON_BACKOFF      = 4'd8
  } poison_state_e;

  // Walker phases
  typedef enum logic [2:0] {
    WALK_IDLE       = 3'd0,
    WALK_SETTLE_IN  = 3'd1,
    WALK_DRAIN_IN   = 3'd2,
    WALK_RUN        = 3'd3,
    WALK_SETTLE_OUT = 3'd4,
    WALK_DRAIN_OUT  = 3'd5,
    WALK_DONE       = 3'd6
  } walk_phase_e;

  // Controller phases
  typedef enum logic [1:0] {
    CTRL_IDLE   = 2'd0,
    CTRL_WALK   = 2'd1,
    CTRL_SETTLE = 2'd2,
    CTRL_WRITES = 2'd3
  } ctrl_phase_e;

  // Line address of a way: a retained copy keeps its source set
  function automatic line_addr_t entry_line(input tag_t tag, input set_t set, input logic retained,
                                            input set_t src_set);
    return {tag, retained ? src_set : set};
  endfunction

  // Whether a is at least b, by a tree of greater and equal terms over the bits, because a
  // chain of group compares along the width does not fit in the cycle behind a result's
  // decode
  function automatic logic line_at_least(input line_addr_t a, input line_addr_t b);
    localparam int unsigned TREE_W = 64;
    logic [TREE_W-1:0] greater;
    logic [TREE_W-1:0] equal;
    greater = '0;
    equal   = '1;
    for (int i = 0; i < LINE_ADDR_W; i++) begin
      greater[i] = a[i] && !b[i];
      equal[i]   = a[i] == b[i];
    end
    for (int span = 1; span < TREE_W; span = 2 * span) begin
      for (int i = 0; i + span < TREE_W; i = i + 2 * span) begin
        greater[i] = greater[i+span] || (equal[i+span] && greater[i]);
        equal[i]   = equal[i+span] && equal[i];
      end
    end
    return greater[0] || equal[0];
  endfunction

  // Window line of chunk k held by one slice and set. The bits above the set index that the
  // slice hash reads first are solved for, so the other bits of the chunk stay fixed.
  function automatic line_addr_t car_line(input line_addr_t base, input way_t chunk,
                                          input set_t set, input slice_t slice,
                                          input logic [1:0] slices_log2);
    line_addr_t       addr;
    logic       [1:0] fold2;
    logic             fold1;

    // Place the chunk above the slice bits
    unique case (slices_log2)
      2'd2:    addr = base | (line_addr_t'(chunk) << (SET_W + 2));
      2'd1:    addr = base | (line_addr_t'(chunk) << (SET_W + 1));
      default: addr = base | (line_addr_t'(chunk) << SET_W);
    endcase
    addr[SET_W-1:0] = set;

    // Fold the bits above the solved ones
    fold2           = '0;
    for (int i = SET_W + 2; i < LINE_ADDR_W; i += 2) begin
      fold2[0] ^= addr[i];
      if (i + 1 < LINE_ADDR_W) fold2[1] ^= addr[i+1];
    end
    fold1 = ^addr[LINE_ADDR_W-1:SET_W+1];

    // Solve the slice bits
    unique case (slices_log2)
      2'd2:    addr[SET_W+1:SET_W] = slice ^ set[1:0] ^ fold2;
      2'd1:    addr[SET_W] = slice[0] ^ set[0] ^ fold1;
      default: ;
    endcase
    return addr;
  endfunction

  // Lines in the window of N ways over S slices
  function automatic line_addr_t car_lines(input logic [WAY_W:0] ways,
                                           input logic [1:0] slices_log2);
    unique case (slices_log2)
      2'd2:    return line_addr_t'(ways) << (SET_W + 2);
      2'd1:    return line_addr_t'(ways) << (SET_W + 1);
      default: return line_addr_t'(ways) << SET_W;
    endcase
  endfunction

endpackage
