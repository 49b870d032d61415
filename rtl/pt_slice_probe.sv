// Probe queue: the probes of home misses that found valid pointers

module pt_slice_probe
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // A home miss allocated its MSHR in the probing state at P3
  output logic      o_room,
  input  logic      i_push,
  // The request's pass; its SCT row gives the destinations
  /* verilator lint_off UNUSEDSIGNAL */
  input  pass_t     i_push_pass,
  /* verilator lint_on UNUSEDSIGNAL */
  input  sct_row_t  i_push_row,
  input  mshr_idx_t i_push_mshr,

  // Next probe pass, destinations in slot order, oldest request first, and its resources
  output logic       o_valid,
  input  logic       i_ready,
  output pass_t      o_pass,
  output pass_need_t o_need,

  // The queued offer and the direct one apart, so that the arbiter checks both and selects
  output logic                     o_queued,
  output pass_need_t               o_queued_need,
  output logic                     o_queued_first,
  output logic       [PROBE_W-1:0] o_queued_idx,
  output logic                     o_direct,
  output pass_need_t               o_direct_need,

  // A probe pass reached P3; served when it hit
  input logic               i_done,
  input logic [PROBE_W-1:0] i_done_idx,
  input logic               i_served,

  // Entries whose request was served by a probe: their later probes are dropped
  output logic [PROBE_DEPTH-1:0] o_hit,

  // The entry a push takes, whose earlier occupant's reservations are no longer its own
  output logic               o_push_take,
  output logic [PROBE_W-1:0] o_push_idx,

  output logic o_empty
);

  localparam int unsigned SLOT_W = SCT_SLOT_W;
  localparam int unsigned CNT_BITS = SCT_SLOT_W + 1;

  typedef struct packed {
    line_addr_t       addr;
    req_kind_e        req_kind;
    part_t            part;
    port_t            port;
    logic [ROB_W-1:0] tag;
    mshr_idx_t        mshr;
    line_mask_t       wmask;
    line_data_t       data;
  } probe_req_t;

  logic       [PROBE_DEPTH-1:0]               valid_r;
  logic       [PROBE_DEPTH-1:0]               hit_r;
  probe_req_t [PROBE_DEPTH-1:0]               req_r;
  set_t       [PROBE_DEPTH-1:0][   SCT_K-1:0] dest_r;
  logic       [PROBE_DEPTH-1:0][CNT_BITS-1:0] count_r;
  logic       [PROBE_DEPTH-1:0][CNT_BITS-1:0] next_r;
  logic       [PROBE_DEPTH-1:0][CNT_BITS-1:0] flight_r;
  // older_r[e] is set when entry e is older than the other entry
  logic       [PROBE_DEPTH-1:0]               older_r;
  logic                                       offer_valid_r;
  (* keep *)logic                                       offer_copy_r;
  logic       [    PROBE_W-1:0]               offer_idx_r;
  set_t                                       offer_set_r;
  logic                                       offer_first_r;
  logic                                       offer_last_r;
  // Next offer when the current one is left (0) or taken (1)
  logic       [            1:0]               cand_valid;
  logic       [            1:0][ PROBE_W-1:0] cand_idx;
  set_t       [            1:0]               cand_set;
  logic       [            1:0]               cand_first;
  logic       [            1:0]               cand_last;
  pass_need_t [            1:0]               cand_need;
  pass_need_t                                 offer_need_r;
  pass_need_t                                 direct_need;
  logic                                       direct;
  logic                                       direct_issue;
  pass_t                                      queue_pass;
  pass_t                                      direct_pass;
  logic       [PROBE_DEPTH-1:0]               finish;
  logic       [    PROBE_W-1:0]               free_idx;
  logic                                       free_any;
  set_t       [      SCT_K-1:0]               push_dest;
  logic       [   CNT_BITS-1:0]               push_count;
  set_t                                       first_dest;

  // Destinations of the valid pointers, packed in slot order
  always_comb begin
    push_dest  = '0;
    push_count = '0;
    for (int k = 0; k < SCT_K; k++) begin
      if (i_push_row[k].valid) begin
        push_dest[push_count[SLOT_W-1:0]] = i_push_row[k].dest;
        push_count                        = push_count + 1'b1;
      end
    end
  end

  // Destination of the first valid pointer, found without the packing count
  always_comb begin
    first_dest = '0;
    for (int k = SCT_K - 1; k >= 0; k--) begin
      if (i_push_row[k].valid) first_dest = i_push_row[k].dest;
    end
  end

  // Free entry for a push
  always_comb begin
    free_idx = '0;
    free_any = 1'b0;
    for (int e = PROBE_DEPTH - 1; e >= 0; e--) begin
      if (!valid_r[e]) begin
        free_idx = PROBE_W'(e);
        free_any = 1'b1;
      end
    end
  end

  assign o_room = free_any;

  // Resources of a probe pass, as pass_need gives them
  function automatic pass_need_t probe_need(input req_kind_e kind, input logic full_line,
                                            input logic [BANK_W-1:0] bank);
    pass_need_t need;
    need       = '0;
    need.bank  = bank;
    need.busy  = access_busy(kind, full_line);
    need.reads = kind == REQ_READ;
    need.slots = kind == REQ_READ;
    return need;
  endfunction

  // Pick the older of the entries with probes left to issue
  function automatic logic [PROBE_W-1:0] older_of(input logic [PROBE_DEPTH-1:0] waiting,
                                                  input logic [PROBE_DEPTH-1:0] older);
    logic [PROBE_W-1:0] idx;
    idx = '0;
    for (int e = PROBE_DEPTH - 1; e >= 0; e--) begin
      if (waiting[e] && (older[e] || !(|(waiting & ~(PROBE_DEPTH'(1) << e))))) begin
        idx = PROBE_W'(e);
      end
    end
    return idx;
  endfunction

  // The queued probe is offered from flops. Its entry, destination and flags are chosen in the
  // cycle before from the next state, once for an offer taken and once for one left, and the
  // grant only selects. A pushed entry is younger than every other, so it is offered only when
  // no other entry has probes left. An entry served by a probe at P3 offers no more.
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      logic [PROBE_DEPTH-1:0] left;
      logic [    PROBE_W-1:0] idx;
      logic [   CNT_BITS-1:0] next;
      for (int e = 0; e < PROBE_DEPTH; e++) begin
        logic taken;
        taken = (c == 1) && offer_valid_r && offer_idx_r == PROBE_W'(e);
        left[e] = valid_r[e] && !hit_r[e] && !(i_done && i_done_idx == PROBE_W'(e) && i_served) &&
            (next_r[e] + CNT_BITS'(taken) != count_r[e]);
      end
      idx  = older_of(left, older_r);
      next = next_r[idx] + CNT_BITS'((c == 1) && offer_valid_r && offer_idx_r == idx);
      if (left != '0) begin
        cand_valid[c] = 1'b1;
        cand_idx[c]   = idx;
        cand_set[c]   = dest_r[idx][next[SLOT_W-1:0]];
        cand_first[c] = next == '0;
        cand_last[c]  = next == count_r[idx] - 1'b1;
        cand_need[c]  = probe_need(req_r[idx].req_kind, &req_r[idx].wmask, cand_set[c][BANK_W-1:0]);
      end else begin
        // A push offered directly and taken continues from its second destination
        next = CNT_BITS'((c == 1) && !offer_valid_r);
        cand_valid[c] = i_push && (next != push_count);
        cand_idx[c] = free_idx;
        cand_set[c] = push_dest[next[SLOT_W-1:0]];
        cand_first[c] = next == '0;
        cand_last[c] = next == push_count - 1'b1;
        cand_need[c] =
            probe_need(i_push_pass.req_kind, &i_push_pass.wmask, cand_set[c][BANK_W-1:0]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_valid_r <= 1'b0;
    end else begin
      offer_valid_r <= cand_valid[i_ready];
    end
  end

  // Keep a copy of the valid flop for the arbiter's final select, apart from the wide pass
  // multiplexer that the valid flop drives
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_copy_r <= 1'b0;
    end else begin
      offer_copy_r <= cand_valid[i_ready];
    end
  end

  always_ff @(posedge i_clk) begin
    offer_idx_r   <= cand_idx[i_ready];
    offer_set_r   <= cand_set[i_ready];
    offer_first_r <= cand_first[i_ready];
    offer_last_r  <= cand_last[i_ready];
    offer_need_r  <= cand_need[i_ready];
  end

  // Offer the first probe of a home miss in the cycle of its P3, straight from the push, when
  // no older probe waits, so that it reaches its own P3 three cycles later. The pass is chosen
  // by the queue alone, because the push is decided late in P3.
  assign direct = i_push && !offer_valid_r;
  assign direct_issue = direct && i_ready;
  assign o_valid = offer_valid_r || direct;
  assign o_pass = offer_valid_r ? queue_pass : direct_pass;

  // Give the arbiter the offer's resources through a narrow multiplexer, the queued offer's
  // from a register, so its bank and return checks do not wait for the wide pass
  assign direct_need = probe_need(i_push_pass.req_kind, &i_push_pass.wmask, first_dest[BANK_W-1:0]);
  assign o_need = offer_valid_r ? offer_need_r : direct_need;

  // Give the two offers apart
  assign o_queued = offer_copy_r;
  assign o_queued_need = offer_need_r;
  assign o_queued_first = offer_first_r;
  assign o_queued_idx = offer_idx_r;
  assign o_direct = i_push;
  assign o_direct_need = direct_need;

  always_comb begin
    queue_pass             = '0;
    queue_pass.kind        = PASS_PROBE;
    queue_pass.set         = offer_set_r;
    queue_pass.sct_set     = offer_set_r;
    queue_pass.addr        = req_r[offer_idx_r].addr;
    queue_pass.req_kind    = req_r[offer_idx_r].req_kind;
    queue_pass.part        = req_r[offer_idx_r].part;
    queue_pass.port        = req_r[offer_idx_r].port;
    queue_pass.tag         = req_r[offer_idx_r].tag;
    queue_pass.mshr        = req_r[offer_idx_r].mshr;
    queue_pass.probe_idx   = offer_idx_r;
    queue_pass.probe_first = offer_first_r;
    queue_pass.probe_last  = offer_last_r;
    queue_pass.wmask       = req_r[offer_idx_r].wmask;
    queue_pass.data        = req_r[offer_idx_r].data;
  end

  always_comb begin
    direct_pass             = '0;
    direct_pass.kind        = PASS_PROBE;
    direct_pass.set         = first_dest;
    direct_pass.sct_set     = first_dest;
    direct_pass.addr        = i_push_pass.addr;
    direct_pass.req_kind    = i_push_pass.req_kind;
    direct_pass.part        = i_push_pass.part;
    direct_pass.port        = i_push_pass.port;
    direct_pass.tag         = i_push_pass.tag;
    direct_pass.mshr        = i_push_mshr;
    direct_pass.probe_idx   = free_idx;
    direct_pass.probe_first = 1'b1;
    direct_pass.probe_last  = push_count == CNT_BITS'(1);
    direct_pass.wmask       = i_push_pass.wmask;
    direct_pass.data        = i_push_pass.data;
  end

  // An entry is done when its request was served or every probe was issued, and no probe of
  // it is still in the pipeline
  always_comb begin
    for (int e = 0; e < PROBE_DEPTH; e++) begin
      logic issue;
      logic done;
      issue = i_ready && offer_valid_r && offer_idx_r == PROBE_W'(e);
      done = i_done && i_done_idx == PROBE_W'(e);
      finish[e] = valid_r[e] && !issue && (hit_r[e] || (done && i_served) ||
                                          next_r[e] == count_r[e]) &&
          (flight_r[e] == CNT_BITS'(done));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      hit_r    <= '0;
      next_r   <= '0;
      flight_r <= '0;
      older_r  <= '0;
    end else begin
      for (int e = 0; e < PROBE_DEPTH; e++) begin
        logic issue;
        logic done;
        issue = i_ready && offer_valid_r && offer_idx_r == PROBE_W'(e);
        done  = i_done && i_done_idx == PROBE_W'(e);
        if (issue) next_r[e] <= next_r[e] + 1'b1;
        flight_r[e] <= flight_r[e] + CNT_BITS'(issue) - CNT_BITS'(done);
        if (done && i_served) hit_r[e] <= 1'b1;
        if (finish[e]) begin
          valid_r[e] <= 1'b0;
          older_r[e] <= 1'b0;
        end
      end
      if (i_push) begin
        valid_r[free_idx]  <= 1'b1;
        hit_r[free_idx]    <= 1'b0;
        next_r[free_idx]   <= CNT_BITS'(direct_issue);
        flight_r[free_idx] <= CNT_BITS'(direct_issue);
        // The new entry is younger than every entry already valid
        older_r            <= valid_r & ~finish;
        older_r[free_idx]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      req_r[free_idx].addr     <= i_push_pass.addr;
      req_r[free_idx].req_kind <= i_push_pass.req_kind;
      req_r[free_idx].part     <= i_push_pass.part;
      req_r[free_idx].port     <= i_push_pass.port;
      req_r[free_idx].tag      <= i_push_pass.tag;
      req_r[free_idx].mshr     <= i_push_mshr;
      req_r[free_idx].wmask    <= i_push_pass.wmask;
      req_r[free_idx].data     <= i_push_pass.data;
      dest_r[free_idx]         <= push_dest;
      count_r[free_idx]        <= push_count;
    end
  end

  assign o_hit       = hit_r;
  assign o_push_take = i_push;
  assign o_push_idx  = free_idx;
  assign o_empty     = valid_r == '0;

`ifndef SYNTHESIS
  // The arbiter's copy of the valid flop follows it
  a_offer_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offer_copy_r == offer_valid_r);

  // The narrow resources are those of the offered pass
  a_need_of_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_need == pass_need(o_pass));

  // The offer is the next probe of the oldest entry with probes left
  logic [PROBE_DEPTH-1:0] pending;
  logic [    PROBE_W-1:0] pick;

  always_comb begin
    for (int e = 0; e < PROBE_DEPTH; e++) begin
      pending[e] = valid_r[e] && !hit_r[e] && (next_r[e] != count_r[e]);
    end
    pick = older_of(pending, older_r);
  end

  a_offer_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offer_valid_r == (|pending));
  a_offer_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      offer_valid_r |-> offer_idx_r == pick &&
      offer_set_r == dest_r[pick][next_r[pick][SLOT_W-1:0]] &&
      offer_first_r == (next_r[pick] == '0) &&
      offer_last_r == (next_r[pick] == count_r[pick] - 1'b1));

  // The first probe of a push goes to the first packed destination
  a_first_dest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> first_dest == push_dest[0]);

  // A push finds room, and names at least one destination
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> free_any && push_count != 0);

  // Every probe reaching P3 belongs to a valid entry with a probe in flight
  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done |-> valid_r[i_done_idx] && flight_r[i_done_idx] != '0);
`endif

endmodule
