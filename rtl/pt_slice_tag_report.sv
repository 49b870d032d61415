// Slice lookup tag-error invalidations and reports

module pt_slice_tag_report
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Walker holds
  input logic [WALK_HOLDS-1:0] i_hold_valid,

  // Invalidation pass in P1
  input logic i_p1_inval,
  input set_t i_p1_set,

  // Failing way found at P2
  input logic i_p2_lookup,
  input logic i_p2_err_any,
  input set_t i_p2_set,
  input way_t i_p2_err_way,

  // Pass in P3 with the copies of its set that it registered. The report reads only the
  // pass, its state view and its victim and removal flags.
  input logic                                       i_p3_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input stage3_t                                    i_p3,
  /* verilator lint_on UNUSEDSIGNAL */
  input tag_t        [NUM_WAYS-1:0]                 i_p3_tags,
  input tag_record_t [NUM_WAYS-1:0]                 i_p3_record,
  input way_mask_t                                  i_p3_fail,
  input logic        [NUM_WAYS-1:0][SYNDROME_W-1:0] i_p3_syndrome,
  input way_mask_t                                  i_p3_entry_sel,
  input tag_t                                       i_p3_entry_tag,

  // Tag invalidation request, taken by the arbiter in the next cycle, and its error report
  output logic         o_inval_valid,
  output set_t         o_inval_set,
  output way_t         o_inval_way,
  output victim_info_t o_inval_meta,
  output logic         o_err_valid,
  output err_rep_t     o_err,

  // A report on its way through P4
  output logic o_busy
);

  // Tag-error reports: the raised invalidation's entry beside its pass in P1 to P3, the entry
  // each walker hold found failing, and the pass of P3 again in P4, where it reports
  tag_err_t                                    inval_err;
  tag_err_t                                    inval_err_p1_r;
  tag_err_t                                    inval_err_p2_r;
  tag_err_t                                    inval_err_p3_r;
  logic      [ WALK_HOLDS-1:0]                 hold_err_valid_r;
  tag_err_t  [ WALK_HOLDS-1:0]                 hold_err_r;
  set_t                                        p3_set;
  logic                                        p3_select;
  logic                                        p3_drop;
  logic                                        p2_inval_blocked;
  logic                                        walk_inspect_p3;
  logic                                        hold_err_found;
  tag_err_t                                    hold_err;
  logic                                        report_inval;
  logic                                        report_walk;
  logic                                        p4_report_r;
  logic                                        p4_select_r;
  logic                                        p4_inspect_r;
  logic                                        p4_inspect_fail_r;
  logic      [WALK_HOLD_W-1:0]                 p4_hold_r;
  set_t                                        p4_set_r;
  way_t                                        p4_way_r;
  tag_err_t                                    p4_entry_r;
  way_mask_t                                   p4_entry_sel_r;
  way_mask_t                                   p4_fail_r;
  logic      [   NUM_WAYS-1:0][SYNDROME_W-1:0] p4_syndrome_r;
  tag_t                                        p4_tag_r;
  logic                                        p4_entry_fail;
  tag_err_t                                    p4_entry_err;

  assign p3_set = i_p3.pass.set;
  assign p3_select = i_p3_valid && i_p3.pass.kind == PASS_SELECT;

  // Raise one invalidation for a way with a tag error, unless one for this set is already on
  // its way, because passes behind it still read the old entry
  assign p2_inval_blocked = (o_inval_valid && o_inval_set == i_p2_set) ||
      (i_p1_inval && i_p1_set == i_p2_set);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_inval_valid <= 1'b0;
    end else begin
      o_inval_valid <= i_p2_lookup && i_p2_err_any && !p2_inval_blocked;
    end
  end

  always_ff @(posedge i_clk) begin
    o_inval_set <= i_p2_set;
    o_inval_way <= i_p2_err_way;
  end

  // Describe the erroneous way from the P3 copies that the same pass registered: valid bit
  // and partition from the state RAM, the source from the record, so that a retained line
  // counts its pointer down whichever of its bits the error hit
  assign o_inval_meta.valid = i_p3.state.valid[o_inval_way];
  assign o_inval_meta.retained = i_p3.state.valid[o_inval_way] && i_p3_record[o_inval_way].retained;
  assign o_inval_meta.src_set = i_p3_record[o_inval_way].src_set;
  assign o_inval_meta.part = i_p3.state.part[o_inval_way];

  // Carry the raised entry beside its invalidation pass, which the arbiter takes at once
  assign inval_err.tag = i_p3_tags[o_inval_way];
  assign inval_err.syndrome = i_p3_syndrome[o_inval_way];

  always_ff @(posedge i_clk) begin
    inval_err_p1_r <= inval_err;
    inval_err_p2_r <= inval_err_p1_r;
    inval_err_p3_r <= inval_err_p2_r;
  end

  // Keep the failing entry that each walker hold inspected until its own invalidation
  assign walk_inspect_p3 = i_p3_valid && i_p3.pass.kind == PASS_WALK &&
      i_p3.pass.wop == WOP_INSPECT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_err_valid_r <= '0;
    end else begin
      for (int h = 0; h < WALK_HOLDS; h++) begin
        if (!i_hold_valid[h] || (report_walk && i_p3.pass.hold == WALK_HOLD_W'(h))) begin
          hold_err_valid_r[h] <= 1'b0;
        end else if (p4_inspect_r && p4_hold_r == WALK_HOLD_W'(h)) begin
          hold_err_valid_r[h] <= p4_inspect_fail_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < WALK_HOLDS; h++) begin
      if (p4_inspect_r && p4_hold_r == WALK_HOLD_W'(h)) hold_err_r[h] <= p4_entry_err;
    end
  end

  // Read the kept entry of the hold in P3. The hold index has unused codes, so the read
  // compares each index and gives nothing for the others.
  always_comb begin
    hold_err_found = 1'b0;
    hold_err       = '0;
    for (int h = 0; h < WALK_HOLDS; h++) begin
      if (i_p3.pass.hold == WALK_HOLD_W'(h)) begin
        hold_err_found = hold_err_valid_r[h];
        hold_err       = hold_err_r[h];
      end
    end
  end

  // Report a tag error once, by the pass that removes the entry or commits its removal: an
  // invalidation whose write went ahead, the walker's invalidation of a failing way it
  // inspected, or a select that took the failing way as its victim. The select's install
  // overwrites the way, and until then the way is reserved, so no other pass reports it.
  assign p3_drop = i_p3.pass.retq && !i_p3.pass.dirty && (|i_p3.pass.poison);
  assign report_inval = i_p3_valid && i_p3.pass.kind == PASS_INVAL && i_p3.inval_done;
  assign report_walk = i_p3_valid && i_p3.pass.kind == PASS_WALK && i_p3.pass.wop == WOP_INVAL &&
      i_p3.inval_done && hold_err_found;

  // Take the pass on to P4, which picks the entry of a select or an inspection from its own
  // copy of the one-hot entry select. The P3 entry select drives the decision stage and the
  // retention queue's offer, so it takes no more load than these flops.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p4_report_r  <= 1'b0;
      p4_select_r  <= 1'b0;
      p4_inspect_r <= 1'b0;
    end else begin
      p4_report_r  <= report_inval || report_walk;
      p4_select_r  <= p3_select && i_p3.victim_found && !p3_drop;
      p4_inspect_r <= walk_inspect_p3;
    end
  end

  always_ff @(posedge i_clk) begin
    p4_inspect_fail_r <= i_p3.entry_err && !i_p3.way_resv;
    p4_hold_r         <= i_p3.pass.hold;
    p4_set_r          <= p3_set;
    p4_way_r          <= (i_p3.pass.kind == PASS_SELECT) ? i_p3.victim_way : i_p3.pass.way;
    p4_entry_r        <= report_inval ? inval_err_p3_r : hold_err;
    p4_entry_sel_r    <= i_p3_entry_sel;
    p4_fail_r         <= i_p3_fail;
    p4_syndrome_r     <= i_p3_syndrome;
    p4_tag_r          <= i_p3_entry_tag;
  end

  always_comb begin
    p4_entry_fail         = 1'b0;
    p4_entry_err.tag      = p4_tag_r;
    p4_entry_err.syndrome = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (p4_entry_sel_r[w]) begin
        p4_entry_fail |= p4_fail_r[w];
        p4_entry_err.syndrome |= p4_syndrome_r[w];
      end
    end
  end

  // Report with the stored tag and the set of the entry
  assign o_err_valid = p4_report_r || (p4_select_r && p4_entry_fail);

  always_comb begin
    tag_err_t entry;
    entry          = p4_select_r ? p4_entry_err : p4_entry_r;
    o_err          = '0;
    o_err.kind     = ERR_TAG;
    o_err.set      = p4_set_r;
    o_err.way      = p4_way_r;
    o_err.addr     = {entry.tag, p4_set_r};
    o_err.syndrome = entry.syndrome;
  end

  assign o_busy = p4_report_r || p4_select_r;

`ifndef SYNTHESIS
  // A raised invalidation has no other of its set ahead of it, in the arbiter or in P1
  a_inval_unblocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inval_valid |-> $past(
      !(i_p1_inval && i_p1_set == i_p2_set)
  ));

  // A report in P4 has one source: a removal in P3 or a select's victim
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(p4_report_r && p4_select_r));
`endif

endmodule
