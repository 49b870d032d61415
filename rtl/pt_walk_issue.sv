// Walk operation issue

module pt_walk_issue
  import pt_pkg::*;
  import pt_walk_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Offers of the poisoned-line slots
  input  logic     [POISON_SLOTS-1:0] i_poison_ready,
  input  logic     [POISON_SLOTS-1:0] i_poison_ready_nxt,
  input  walk_op_t [POISON_SLOTS-1:0] i_poison_op,
  output logic     [POISON_SLOTS-1:0] o_poison_issue,

  // Offers of the walk's slots, and whether its lane holds an operation
  input  logic     [WALK_SLOTS-1:0] i_walk_ready,
  input  logic     [WALK_SLOTS-1:0] i_walk_ready_nxt,
  input  walk_op_t [WALK_SLOTS-1:0] i_walk_op,
  output logic     [WALK_SLOTS-1:0] o_walk_issue,
  output logic                      o_walk_queued,

  // Operations into the slice pipeline
  output logic     o_wop_valid,
  input  logic     i_wop_ready,
  output walk_op_t o_wop
);

  // Lanes, the poisoned-line lane offered first
  localparam int unsigned LANES = 2;
  localparam int unsigned LANE_POISON = 0;
  localparam int unsigned LANE_WALK = 1;

  // Fields of an operation that the slice arbitrates on, all but the line
  typedef struct packed {
    wop_kind_e              kind;
    logic [WALK_HOLD_W-1:0] hold;
    set_t                   set;
    way_t                   way;
    logic                   writeback;
    victim_info_t           entry;
    part_t                  part;
  } wop_ctrl_t;

  // Line queue of one lane
  typedef logic [1:0] pair_bits_t;
  typedef line_addr_t [1:0] line_pair_t;

  // Picks, output registers and line queues
  logic       [  WALK_HOLDS-1:0] offer_nxt;
  logic       [  WALK_HOLDS-1:0] pick;
  logic       [POISON_SLOTS-1:0] pick_nxt;
  logic       [  WALK_SLOTS-1:0] walk_pick_nxt;
  logic       [       LANES-1:0] lane_offer;
  logic       [       LANES-1:0] issue;
  logic       [       LANES-1:0] pop;
  logic       [       LANES-1:0] wop_valid_r;
  wop_ctrl_t  [       LANES-1:0] wop_r;
  logic       [       LANES-1:0] spare_valid_r;
  wop_ctrl_t  [       LANES-1:0] spare_r;
  wop_ctrl_t  [       LANES-1:0] ctrl_nxt;
  pair_bits_t [       LANES-1:0] line_valid_r;
  line_pair_t [       LANES-1:0] line_r;
  logic       [       LANES-1:0] line_head_r;
  logic       [       LANES-1:0] line_tail_r;
  walk_op_t   [       LANES-1:0] wop_nxt;
  logic                          port_poison;
  (* keep *)logic                          port_poison_copy_r;

  // Pick the next operation of each lane one-hot, from the next cycle's offers, and register
  // the picks so the operation multiplexers start at flops
  assign offer_nxt = {i_walk_ready_nxt, i_poison_ready_nxt};

  always_comb begin
    for (int k = 0; k < POISON_SLOTS; k++) begin
      pick_nxt[k] = offer_nxt[k] && !(|(offer_nxt & ((WALK_HOLDS'(1) << k) - 1'b1)));
    end
    for (int k = 0; k < WALK_SLOTS; k++) begin
      walk_pick_nxt[k] = i_walk_ready_nxt[k] &&
          !(|(i_walk_ready_nxt & ((WALK_SLOTS'(1) << k) - 1'b1)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick <= '0;
    end else begin
      pick <= {walk_pick_nxt, pick_nxt};
    end
  end

  always_comb begin
    wop_nxt = '0;
    for (int k = 0; k < POISON_SLOTS; k++) begin
      if (pick[k]) wop_nxt[LANE_POISON] |= i_poison_op[k];
    end
    for (int k = 0; k < WALK_SLOTS; k++) begin
      if (pick[POISON_SLOTS+k]) wop_nxt[LANE_WALK] |= i_walk_op[k];
    end
  end

  // Issue each lane into a two-entry output register of its own. The slots see only whether
  // their lane's spare entry is free, so the slice's late acceptance reaches nothing but the
  // register enables. The line address goes to a queue of its own, whose free entries load in
  // every cycle, to keep the acceptance off its enables.
  assign lane_offer[LANE_POISON] = |i_poison_ready;
  assign lane_offer[LANE_WALK]   = |i_walk_ready;
  assign issue                   = lane_offer & ~spare_valid_r;
  assign o_poison_issue          = issue[LANE_POISON] ? pick[POISON_SLOTS-1:0] : '0;
  assign o_walk_issue            = issue[LANE_WALK] ? pick[WALK_HOLDS-1:POISON_SLOTS] : '0;

  // Offer the poisoned-line lane whenever it holds an operation. A walk operation may wait for
  // a write-back credit or for a pass that the read hold stops, and the poisoned-line slots
  // behind it would then keep the read hold up.
  assign port_poison             = wop_valid_r[LANE_POISON];
  assign pop[LANE_POISON]        = port_poison && i_wop_ready;
  assign pop[LANE_WALK]          = !port_poison && wop_valid_r[LANE_WALK] && i_wop_ready;

  // Split off the line address
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      ctrl_nxt[l].kind      = wop_nxt[l].kind;
      ctrl_nxt[l].hold      = wop_nxt[l].hold;
      ctrl_nxt[l].set       = wop_nxt[l].set;
      ctrl_nxt[l].way       = wop_nxt[l].way;
      ctrl_nxt[l].writeback = wop_nxt[l].writeback;
      ctrl_nxt[l].entry     = wop_nxt[l].entry;
      ctrl_nxt[l].part      = wop_nxt[l].part;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wop_valid_r   <= '0;
      spare_valid_r <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (!wop_valid_r[l] || pop[l]) begin
          wop_valid_r[l]   <= spare_valid_r[l] || issue[l];
          spare_valid_r[l] <= 1'b0;
        end else if (issue[l]) begin
          spare_valid_r[l] <= 1'b1;
        end
      end
    end
  end

  // Keep a copy of the poisoned-line lane's valid flop. It selects only the fields that the
  // slice decodes into its bank and return checks, so that their multiplexer is not behind the
  // select tree of the whole operation.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_poison_copy_r <= 1'b0;
    end else if (!wop_valid_r[LANE_POISON] || pop[LANE_POISON]) begin
      port_poison_copy_r <= spare_valid_r[LANE_POISON] || issue[LANE_POISON];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (!wop_valid_r[l] || pop[l]) begin
        wop_r[l] <= spare_valid_r[l] ? spare_r[l] : ctrl_nxt[l];
      end
      if (!spare_valid_r[l]) begin
        spare_r[l] <= ctrl_nxt[l];
      end
    end
  end

  // Queue the line addresses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r <= '0;
      line_head_r  <= '0;
      line_tail_r  <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (pop[l]) begin
          line_valid_r[l][line_head_r[l]] <= 1'b0;
          line_head_r[l]                  <= !line_head_r[l];
        end
        if (issue[l]) begin
          line_valid_r[l][line_tail_r[l]] <= 1'b1;
          line_tail_r[l]                  <= !line_tail_r[l];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int e = 0; e < 2; e++) begin
        if (!line_valid_r[l][e]) line_r[l][e] <= wop_nxt[l].addr;
      end
    end
  end

  // Drive the port from the offered lane's head, the checked fields through the copy
  always_comb begin
    wop_ctrl_t poison_head;
    wop_ctrl_t walk_head;
    poison_head = wop_r[LANE_POISON];
    walk_head = wop_r[LANE_WALK];
    o_wop.kind = port_poison_copy_r ? poison_head.kind : walk_head.kind;
    o_wop.set = port_poison_copy_r ? poison_head.set : walk_head.set;
    o_wop.writeback = port_poison_copy_r ? poison_head.writeback : walk_head.writeback;
    o_wop.hold = port_poison ? poison_head.hold : walk_head.hold;
    o_wop.way = port_poison ? poison_head.way : walk_head.way;
    o_wop.entry = port_poison ? poison_head.entry : walk_head.entry;
    o_wop.part = port_poison ? poison_head.part : walk_head.part;
    o_wop.addr      = port_poison ? line_r[LANE_POISON][line_head_r[LANE_POISON]] :
        line_r[LANE_WALK][line_head_r[LANE_WALK]];
  end

  assign o_wop_valid   = |wop_valid_r;
  assign o_walk_queued = wop_valid_r[LANE_WALK];

`ifndef SYNTHESIS
  // The copy of the lane's valid flop follows it
  a_port_poison_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      port_poison_copy_r == wop_valid_r[LANE_POISON]);

  // An offered operation stays until taken, except that a poisoned-line operation may take
  // the port from a waiting walk operation
  a_wop_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wop_valid && !i_wop_ready |=> o_wop_valid && ($stable(
      o_wop
  ) || (port_poison && !$past(
      port_poison
  ))));

  for (genvar l = 0; l < LANES; l++) begin : g_lane_check
    a_spare_behind_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r[l] |-> wop_valid_r[l]);

    a_line_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (line_valid_r[l] != '0) == wop_valid_r[l] && (&line_valid_r[l]) == spare_valid_r[l] &&
        (!wop_valid_r[l] || line_valid_r[l][line_head_r[l]]));
  end

  // Each lane holds only its own slots' operations
  a_lane_poison :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wop_valid_r[LANE_POISON] |-> wop_r[LANE_POISON].hold >= WALK_HOLD_W'(WALK_SLOTS));
  a_lane_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wop_valid_r[LANE_WALK] |-> wop_r[LANE_WALK].hold < WALK_HOLD_W'(WALK_SLOTS));

  // A poisoned-line operation never waits behind a walk operation: an offer enters its lane at
  // once unless two poisoned-line operations wait, and the port shows that lane first. The
  // cycles in which a walk operation is offered while a poisoned-line slot offers and its lane
  // is empty are counted, and at most one passes before the lane takes the offer.
  a_poison_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_offer[LANE_POISON] && !spare_valid_r[LANE_POISON] |-> o_poison_issue != '0);

  logic [2:0] poison_behind_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !(lane_offer[LANE_POISON] && o_wop_valid && !port_poison)) begin
      poison_behind_r <= '0;
    end else if (poison_behind_r != '1) begin
      poison_behind_r <= poison_behind_r + 1'b1;
    end
  end

  a_poison_not_behind_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) poison_behind_r <= 3'd1);

  a_pick_first_poison :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      pick[POISON_SLOTS-1:0]
  ) && (pick[POISON_SLOTS-1:0] & i_poison_ready) == pick[POISON_SLOTS-1:0] &&
      ((i_poison_ready != '0) == (pick[POISON_SLOTS-1:0] != '0)) &&
      ((pick[POISON_SLOTS-1:0] - 1'b1) & i_poison_ready & ~pick[POISON_SLOTS-1:0]) == '0);

  a_pick_first_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      pick[WALK_HOLDS-1:POISON_SLOTS]
  ) && (pick[WALK_HOLDS-1:POISON_SLOTS] & i_walk_ready) == pick[WALK_HOLDS-1:POISON_SLOTS] &&
      ((i_walk_ready != '0) == (pick[WALK_HOLDS-1:POISON_SLOTS] != '0)) &&
      ((pick[WALK_HOLDS-1:POISON_SLOTS] - 1'b1) &
       i_walk_ready & ~pick[WALK_HOLDS-1:POISON_SLOTS]) == '0);
`endif

endmodule
