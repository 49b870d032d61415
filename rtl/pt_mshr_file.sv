// MSHR file

module pt_mshr_file
  import pt_pkg::*;
  import pt_mshr_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Entry view for the hazard CAM and merge decisions, all registered
  output logic       [NUM_MSHR-1:0] o_valid,
  output line_addr_t [NUM_MSHR-1:0] o_addr,
  output logic       [NUM_MSHR-1:0] o_rd_mergeable,
  output logic       [NUM_MSHR-1:0] o_wr_mergeable,
  output logic                      o_alloc_ready,
  output mshr_idx_t                 o_alloc_idx,

  // Ways held by selected victims until their install pass ends
  output logic       [NUM_MSHR-1:0] o_resv_valid,
  output set_t       [NUM_MSHR-1:0] o_resv_set,
  output way_t       [NUM_MSHR-1:0] o_resv_way,
  output logic       [NUM_MSHR-1:0] o_victim_valid,
  output line_addr_t [NUM_MSHR-1:0] o_victim_addr,

  // Commands from P3
  input logic      i_cmd_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input mshr_cmd_t i_cmd,
  /* verilator lint_on UNUSEDSIGNAL */

  // Passes for the pipeline and their outcomes
  output logic  o_mop_valid,
  input  logic  i_mop_ready,
  output mop_t  o_mop,
  input  logic  i_mres_valid,
  input  mres_t i_mres,

  // Memory reads and fills
  output logic      o_mrd_valid,
  output mem_rd_t   o_mrd,
  input  logic      i_mrd_credit,
  input  logic      i_fill_valid,
  input  mem_fill_t i_fill,

  // Read data for targets
  output logic     o_ret_valid,
  input  logic     i_ret_ready,
  output rd_resp_t o_ret,

  // Lines for the write-back buffer
  output logic      o_wb_valid,
  input  logic      i_wb_ready,
  output wb_entry_t o_wb,

  // Victim halves forwarded into an entry whose line they are
  input logic      i_fwd_valid,
  input mshr_fwd_t i_fwd,

  // Fill errors for the error log
  output logic     o_err_valid,
  output err_rep_t o_err,

  // Entries in use, and entries freed this cycle
  output logic [NUM_MSHR-1:0] o_busy,
  output logic [NUM_MSHR-1:0] o_free,

  output logic o_idle
);

  localparam int unsigned FWD_COUNT_W = 4;
  localparam int unsigned CMD_GROUPS = 4;
  localparam int unsigned GROUP_W = $clog2(CMD_GROUPS);
  localparam int unsigned GROUP_SIZE = NUM_MSHR / CMD_GROUPS;

  // Command decode
  logic                                             cmd_write;
  logic                                             cmd_full;
  logic                                             cmd_alloc;
  logic                                             cmd_merge_rd;
  logic                                             cmd_merge_wr;
  logic                                             cmd_probe_hit;
  logic                                             cmd_probe_miss;
  logic                                             cmd_fwd;
  logic         [   NUM_MSHR-1:0]                   cmd_sel;
  logic         [   NUM_MSHR-1:0]                   alloc_vec;
  logic         [   NUM_MSHR-1:0]                   shown_vec;
  logic         [   NUM_MSHR-1:0]                   merge_rd_vec;
  logic         [   NUM_MSHR-1:0]                   merge_wr_vec;
  logic         [   NUM_MSHR-1:0]                   probe_hit_vec;
  logic         [   NUM_MSHR-1:0]                   probe_miss_vec;
  logic         [   NUM_MSHR-1:0]                   fwd_cmd_vec;
  mshr_target_t                                     cmd_target;
  logic                                             cmd_alloc_read;
  logic                                             cmd_answer_only;

  // Command register
  logic                                             alloc_q;
  logic                                             probe_miss_q;
  logic                                             fwd_cmd_q;
  logic         [   NUM_MSHR-1:0]                   cmd_sel_q;
  mshr_idx_t                                        cmd_idx_q;
  line_addr_t                                       cmd_addr_q;
  part_t                                            cmd_part_q;
  mshr_target_t                                     cmd_target_q;
  logic                                             cmd_write_q;
  logic                                             cmd_full_q;
  logic                                             cmd_noalloc_q;
  logic                                             cmd_mem_err_q;
  logic                                             cmd_probing_q;
  logic                                             cmd_read_now_q;
  logic                                             cmd_alloc_read_q;
  logic         [ CMD_GROUPS-1:0]                   cmd_group;
  logic         [ CMD_GROUPS-1:0]                   alloc_group_q;
  logic         [ CMD_GROUPS-1:0]                   shown_group_q;
  logic         [ CMD_GROUPS-1:0]                   merge_rd_group_q;
  logic         [ CMD_GROUPS-1:0]                   merge_wr_group_q;
  logic         [ CMD_GROUPS-1:0]                   probe_hit_group_q;

  // Forward window
  logic         [FWD_COUNT_W-1:0]                   fwd_expect_r;
  logic         [FWD_COUNT_W-1:0]                   fwd_expect_nxt;
  logic                                             fwd_block_nxt;
  logic                                             wr_block_nxt;
  logic                                             wr_block_r;
  logic         [   NUM_MSHR-1:0]                   fwd_half_vec;
  logic         [   NUM_MSHR-1:0]                   fwd_high_q;
  logic         [   NUM_MSHR-1:0]                   fwd_dirty_q;
  logic         [   NUM_MSHR-1:0]                   fwd_poison_q;

  // Entry outputs
  logic         [   NUM_MSHR-1:0]                   valid;
  logic         [   NUM_MSHR-1:0]                   busy;
  logic         [   NUM_MSHR-1:0]                   busy_view;
  logic         [   NUM_MSHR-1:0]                   read_held;
  logic         [   NUM_MSHR-1:0]                   rd_mergeable;
  logic         [   NUM_MSHR-1:0]                   wr_mergeable;
  part_t        [   NUM_MSHR-1:0]                   part;
  victim_info_t [   NUM_MSHR-1:0]                   victim;
  logic         [   NUM_MSHR-1:0]                   mrd_req;
  logic         [   NUM_MSHR-1:0]                   pass_req;
  mop_kind_e    [   NUM_MSHR-1:0]                   pass_kind;
  logic         [   NUM_MSHR-1:0]                   install_req;
  logic         [   NUM_MSHR-1:0]                   wb_req;
  logic         [   NUM_MSHR-1:0]                   ans_req;
  logic         [   NUM_MSHR-1:0]                   fill_error;
  logic         [   NUM_MSHR-1:0]                   dirty;
  logic         [   NUM_MSHR-1:0]                   err;
  logic         [   NUM_MSHR-1:0]                   line_whole;
  tcount_t      [   NUM_MSHR-1:0]                   num_targets;
  mshr_target_t [   NUM_MSHR-1:0][MSHR_TARGETS-1:0] targets;

  // Per-entry events
  logic         [   NUM_MSHR-1:0]                   fill_high_q;
  logic         [   NUM_MSHR-1:0]                   fill_err_q;
  logic         [   NUM_MSHR-1:0]                   fill_vec;
  logic         [   NUM_MSHR-1:0]                   fill_next_vec;
  logic         [   NUM_MSHR-1:0]                   fwd_next_vec;
  logic         [   NUM_MSHR-1:0]                   mres_vec;
  logic         [   NUM_MSHR-1:0]                   mres_now_vec;
  logic                                             selected_q;
  logic                                             selected_victim_q;
  mres_kind_e                                       mres_kind_q;
  logic                                             mres_victim_valid_q;
  logic         [   NUM_MSHR-1:0]                   mres_sel_q;
  logic         [   NUM_MSHR-1:0]                   selected_vec;
  logic         [   NUM_MSHR-1:0]                   selected_victim_vec;
  logic         [   NUM_MSHR-1:0]                   resv_valid;
  logic         [   NUM_MSHR-1:0]                   victim_valid;
  logic         [   NUM_MSHR-1:0]                   mrd_taken_vec;
  logic                                             mrd_idle;
  logic         [   NUM_MSHR-1:0]                   wb_done_vec;
  logic         [   NUM_MSHR-1:0]                   ans_taken_vec;
  logic         [   NUM_MSHR-1:0]                   ans_done_vec;
  logic         [   NUM_MSHR-1:0]                   taken_q;

  // Allocation
  logic         [   NUM_MSHR-1:0]                   free_vec;
  mshr_idx_t                                        free_idx;
  logic                                             free_any;
  logic         [   NUM_MSHR-1:0]                   free_vec_excl;
  mshr_idx_t                                        free_idx_excl;
  logic                                             free_any_excl;
  mshr_idx_t                                        alloc_idx_r;
  logic                                             alloc_any_r;
  mshr_idx_t                                        alloc_idx_excl_r;
  logic                                             alloc_any_excl_r;
  logic                                             alloc_block_r;
  mshr_idx_t                                        offer_idx;
  logic                                             offer_any;
  logic         [   NUM_MSHR-1:0]                   offer;

  // Memory read issue
  logic         [   NUM_MSHR-1:0]                   pick_sel;

  // Fill-buffer reads
  logic         [NUM_READERS-1:0]                   rd_req;
  mshr_idx_t    [NUM_READERS-1:0]                   rd_idx;
  logic         [NUM_READERS-1:0]                   rd_grant;
  logic                                             rd_starved;
  logic         [NUM_READERS-1:0]                   line_valid;
  line_data_t                                       line_data;
  line_mask_t                                       line_mask;
  word_flags_t                                      line_poison;

  // Error reports and drain tracking
  logic                                             err_valid_r;
  err_rep_t                                         err_r;
  line_addr_t                                       err_addr;
  logic         [   NUM_MSHR-1:0]                   busy_q;

  // Decode the P3 command. A new write marked mem_err has been answered with an error and is
  // dropped, while merges are honoured whatever their mem_err says.
  assign cmd_write = i_cmd.kind inside {REQ_WRITE, REQ_WRITE_NA, REQ_STASH};
  assign cmd_full = &i_cmd.wmask;
  assign cmd_alloc = i_cmd_valid && (i_cmd.cmd == MCMD_ALLOC) && !(i_cmd.mem_err && cmd_write);
  assign cmd_merge_rd = i_cmd_valid && (i_cmd.cmd == MCMD_MERGE_RD);
  assign cmd_merge_wr = i_cmd_valid && (i_cmd.cmd == MCMD_MERGE_WR);
  assign cmd_probe_hit = i_cmd_valid && (i_cmd.cmd == MCMD_PROBE_HIT);
  assign cmd_probe_miss = i_cmd_valid && (i_cmd.cmd == MCMD_PROBE_MISS);
  assign cmd_fwd = i_cmd_valid && (i_cmd.cmd == MCMD_FWD);
  assign cmd_sel = index_onehot(i_cmd.idx);
  assign cmd_target = '{port: i_cmd.port, slot: i_cmd.tag};
  assign cmd_alloc_read = !i_cmd.mem_err && !(cmd_write && (i_cmd.noalloc || cmd_full)) &&
      (!i_cmd.probing || i_cmd.read_now);

  // A read of a request accepted while memory was not ready, allocated without probes, only
  // answers with an error and stays out of the CAM
  assign cmd_answer_only = i_cmd.mem_err && !i_cmd.probing;

  // Register the command for the entries, which apply it a cycle after P3. Only the valid bits
  // and the entry select depend on the P3 decision.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_q      <= 1'b0;
      probe_miss_q <= 1'b0;
      fwd_cmd_q    <= 1'b0;
    end else begin
      alloc_q      <= cmd_alloc;
      probe_miss_q <= cmd_probe_miss;
      fwd_cmd_q    <= cmd_fwd;
    end
  end

  always_ff @(posedge i_clk) begin
    cmd_sel_q        <= cmd_sel;
    cmd_idx_q        <= i_cmd.idx;
    cmd_addr_q       <= i_cmd.addr;
    cmd_part_q       <= i_cmd.part;
    cmd_target_q     <= cmd_target;
    cmd_write_q      <= cmd_write;
    cmd_full_q       <= cmd_full;
    cmd_noalloc_q    <= i_cmd.noalloc;
    cmd_mem_err_q    <= i_cmd.mem_err;
    cmd_probing_q    <= i_cmd.probing;
    cmd_read_now_q   <= i_cmd.read_now;
    cmd_alloc_read_q <= cmd_alloc_read;
  end

  // Keep a copy of the command bits that reach the entry view for each group of entries. The
  // view is read by index at P3 in the same cycle, and one flop driving every entry took a
  // third of the cycle in its buffer tree.
  assign cmd_group = CMD_GROUPS'(1) << i_cmd.idx[MSHR_W-1-:GROUP_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_group_q     <= '0;
      shown_group_q     <= '0;
      merge_rd_group_q  <= '0;
      merge_wr_group_q  <= '0;
      probe_hit_group_q <= '0;
    end else begin
      alloc_group_q     <= cmd_alloc ? cmd_group : '0;
      shown_group_q     <= (cmd_alloc && !cmd_answer_only) ? cmd_group : '0;
      merge_rd_group_q  <= cmd_merge_rd ? cmd_group : '0;
      merge_wr_group_q  <= cmd_merge_wr ? cmd_group : '0;
      probe_hit_group_q <= cmd_probe_hit ? cmd_group : '0;
    end
  end

  for (genvar e = 0; e < NUM_MSHR; e++) begin : g_cmd_vec
    assign alloc_vec[e]     = alloc_group_q[e/GROUP_SIZE] && cmd_sel_q[e];
    assign shown_vec[e]     = shown_group_q[e/GROUP_SIZE] && cmd_sel_q[e];
    assign merge_rd_vec[e]  = merge_rd_group_q[e/GROUP_SIZE] && cmd_sel_q[e];
    assign merge_wr_vec[e]  = merge_wr_group_q[e/GROUP_SIZE] && cmd_sel_q[e];
    assign probe_hit_vec[e] = probe_hit_group_q[e/GROUP_SIZE] && cmd_sel_q[e];
  end

  assign probe_miss_vec = probe_miss_q ? cmd_sel_q : '0;
  assign fwd_cmd_vec    = fwd_cmd_q ? cmd_sel_q : '0;

  // Decode fills, forwarded halves and pass outcomes
  assign mres_now_vec   = i_mres_valid ? index_onehot(i_mres.idx) : '0;

  // Register pass outcomes for the entries, as commands. The way and victim of a select are
  // taken at P3 under the entry's own index, and only the outcome waits a cycle. The entry
  // select carries the valid bit, and a selected way has flags of its own, because P1 reads
  // the view built from them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mres_sel_q <= '0;
    end else begin
      mres_sel_q <= mres_now_vec;
    end
  end

  always_ff @(posedge i_clk) begin
    mres_kind_q         <= i_mres.kind;
    mres_victim_valid_q <= i_mres.victim_valid;
    selected_q          <= i_mres.kind == MRES_SELECTED;
    selected_victim_q   <= (i_mres.kind == MRES_SELECTED) && i_mres.victim_valid;
  end

  assign mres_vec            = mres_sel_q;
  assign selected_vec        = selected_q ? mres_sel_q : '0;
  assign selected_victim_vec = selected_victim_q ? mres_sel_q : '0;

  // Register fill beats for the entries, decoded so that every entry has flops of its own.
  // The fill buffer stores a beat's data in the cycle the entries see it, so no entry can use
  // a line before its data is stored.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_vec <= '0;
    end else begin
      fill_vec <= fill_next_vec;
    end
  end

  always_ff @(posedge i_clk) begin
    fill_high_q <= i_fill.beat ? fill_next_vec : '0;
    fill_err_q  <= i_fill.err ? fill_next_vec : '0;
  end

  // Register forwarded halves for the entries, as fill beats
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_half_vec <= '0;
    end else begin
      fwd_half_vec <= fwd_next_vec;
    end
  end

  always_ff @(posedge i_clk) begin
    fwd_high_q   <= i_fwd.half ? fwd_next_vec : '0;
    fwd_dirty_q  <= i_fwd.dirty ? fwd_next_vec : '0;
    fwd_poison_q <= (|i_fwd.poison) ? fwd_next_vec : '0;
  end

  // Find the fill beats and forwarded halves that reach the entries in the next cycle
  assign fill_next_vec = i_fill_valid ? index_onehot(i_fill.idx) : '0;
  assign fwd_next_vec = i_fwd_valid ? index_onehot(i_fwd.idx) : '0;

  // Count the forwarded halves still due, from the registered MCMD_FWD. From the second
  // cycle after the command until the cycle after the last half, new allocations and write
  // merges are refused, so P3 writes and forwarded halves never meet in the fill buffer. A
  // write of the cycle after the command leaves the fill buffer before the first half can
  // enter it. A write merge is also refused for a cycle when a line read waited for the fill
  // buffer's port, which the merge's read-modify-write takes.
  assign fwd_expect_nxt = (fwd_expect_r - (i_fwd_valid ? FWD_COUNT_W'(1) : '0)) +
      (fwd_cmd_q ? FWD_COUNT_W'(2) : '0);
  assign fwd_block_nxt = fwd_cmd_q || (fwd_expect_r != '0);
  assign wr_block_nxt = fwd_block_nxt || rd_starved;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_expect_r <= '0;
      wr_block_r   <= 1'b0;
    end else begin
      fwd_expect_r <= fwd_expect_nxt;
      wr_block_r   <= wr_block_nxt;
    end
  end

  // Build the entries
  for (genvar e = 0; e < NUM_MSHR; e++) begin : g_entry
    pt_mshr_entry u_entry (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_alloc            (alloc_vec[e]),
      .i_merge_rd         (merge_rd_vec[e]),
      .i_merge_wr         (merge_wr_vec[e]),
      .i_probe_hit        (probe_hit_vec[e]),
      .i_probe_miss       (probe_miss_vec[e]),
      .i_fwd_cmd          (fwd_cmd_vec[e]),
      .i_cmd_part         (cmd_part_q),
      .i_cmd_target       (cmd_target_q),
      .i_cmd_write        (cmd_write_q),
      .i_cmd_full         (cmd_full_q),
      .i_cmd_noalloc      (cmd_noalloc_q),
      .i_cmd_mem_err      (cmd_mem_err_q),
      .i_cmd_probing      (cmd_probing_q),
      .i_cmd_read_now     (cmd_read_now_q),
      .i_offer            (offer[e]),
      .i_offer_addr       (i_cmd.addr),
      .i_mrd_taken        (mrd_taken_vec[e]),
      .i_fill_next        (fill_next_vec[e]),
      .i_fill_next_beat   (i_fill.beat),
      .i_fwd_next         (fwd_next_vec[e]),
      .i_fill             (fill_vec[e]),
      .i_fill_beat        (fill_high_q[e]),
      .i_fill_err         (fill_err_q[e]),
      .i_fwd_half         (fwd_half_vec[e]),
      .i_fwd_half_sel     (fwd_high_q[e]),
      .i_fwd_dirty        (fwd_dirty_q[e]),
      .i_fwd_poison       (fwd_poison_q[e]),
      .i_pass_taken       (taken_q[e]),
      .i_mres             (mres_vec[e]),
      .i_mres_kind        (mres_kind_q),
      .i_mres_victim_valid(mres_victim_valid_q),
      .i_mres_now         (mres_now_vec[e]),
      .i_mres_way         (i_mres.way),
      .i_mres_victim_addr (i_mres.victim_addr),
      .i_mres_victim      (i_mres.victim),
      .i_wb_done          (wb_done_vec[e]),
      .i_ans_taken        (ans_taken_vec[e]),
      .i_ans_done         (ans_done_vec[e]),
      .o_valid            (valid[e]),
      .o_busy             (busy[e]),
      .o_read_held        (read_held[e]),
      .o_rd_mergeable     (rd_mergeable[e]),
      .o_wr_mergeable     (wr_mergeable[e]),
      .o_addr             (o_addr[e]),
      .o_part             (part[e]),
      .o_resv_valid       (resv_valid[e]),
      .o_resv_way         (o_resv_way[e]),
      .o_victim_valid     (victim_valid[e]),
      .o_victim_addr      (o_victim_addr[e]),
      .o_victim           (victim[e]),
      .o_mrd_req          (mrd_req[e]),
      .o_pass_req         (pass_req[e]),
      .o_pass_kind        (pass_kind[e]),
      .o_wb_req           (wb_req[e]),
      .o_ans_req          (ans_req[e]),
      .o_fill_error       (fill_error[e]),
      .o_dirty            (dirty[e]),
      .o_err              (err[e]),
      .o_line_whole       (line_whole[e]),
      .o_num_targets      (num_targets[e]),
      .o_targets          (targets[e])
    );

    assign o_resv_set[e]  = addr_set(o_addr[e]);
    assign install_req[e] = pass_req[e] && (pass_kind[e] == MOP_INSTALL);
  end

  // Show an allocation, a probe hit and a selected way still in the registers as if applied,
  // so P1 and P3 see the same view as with a command applied at P3. A merge in the register
  // closes its entry to merges of the same kind for that cycle.
  assign o_valid        = (valid & ~probe_hit_vec) | shown_vec;
  assign busy_view      = busy | alloc_vec;
  assign o_busy         = busy_view;
  assign o_rd_mergeable = rd_mergeable & ~merge_rd_vec;
  assign o_resv_valid   = resv_valid | selected_vec;
  assign o_victim_valid = victim_valid | selected_victim_vec;
  assign o_wr_mergeable = wr_block_r ? '0 : (wr_mergeable & ~merge_wr_vec);

  // Fill buffers
  pt_mshr_fill_buf u_fill_buf (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_wr_valid   (cmd_alloc || cmd_merge_wr),
    .i_wr_alloc   (cmd_alloc),
    .i_wr_idx     (i_cmd.idx),
    .i_wr_mask    (cmd_write ? i_cmd.wmask : '0),
    .i_wr_data    (i_cmd.wdata),
    .i_fwd_valid  (i_fwd_valid),
    .i_fwd        (i_fwd),
    .i_fill_valid (i_fill_valid),
    .i_fill_idx   (i_fill.idx),
    .i_fill_beat  (i_fill.beat),
    .i_fill_data  (i_fill.data),
    .i_rd_req     (rd_req),
    .i_rd_idx     (rd_idx),
    .o_rd_grant   (rd_grant),
    .o_rd_starved (rd_starved),
    .o_line_valid (line_valid),
    .o_line_data  (line_data),
    .o_line_mask  (line_mask),
    .o_line_poison(line_poison)
  );

  // Offer the lowest free entry, leaving out the one in the command register and one taken
  // this cycle. Both candidates come from registered state only, so the command from P3 just
  // selects one. An entry waiting to discard a fill is not free.
  assign free_vec      = ~busy_view;
  assign free_vec_excl = ~busy_view & ~offer;

  pt_find_first #(
    .N(NUM_MSHR)
  ) u_free (
    .i_bits (free_vec),
    .o_index(free_idx),
    .o_any  (free_any)
  );

  pt_find_first #(
    .N(NUM_MSHR)
  ) u_free_excl (
    .i_bits (free_vec_excl),
    .o_index(free_idx_excl),
    .o_any  (free_any_excl)
  );

  // Keep both candidates and let the registered allocation pick one, so the P3 decision
  // reaches no flop here. The offered entry takes the line address of every P3 command, so
  // an allocation shows its line in o_addr from the next cycle while the entry applies it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_idx_r      <= '0;
      alloc_any_r      <= 1'b1;
      alloc_idx_excl_r <= '0;
      alloc_any_excl_r <= 1'b0;
      alloc_block_r    <= 1'b0;
    end else begin
      alloc_idx_r      <= free_idx;
      alloc_any_r      <= free_any;
      alloc_idx_excl_r <= free_idx_excl;
      alloc_any_excl_r <= free_any_excl;
      alloc_block_r    <= fwd_block_nxt;
    end
  end

  assign offer_idx     = alloc_q ? alloc_idx_excl_r : alloc_idx_r;
  assign offer_any     = alloc_q ? alloc_any_excl_r : alloc_any_r;
  assign offer         = offer_any ? index_onehot(offer_idx) : '0;

  assign o_alloc_ready = offer_any && !alloc_block_r;
  assign o_alloc_idx   = offer_idx;

  // Issue memory reads
  pt_mshr_mem_rd u_mem_rd (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_mrd_req       (mrd_req),
    .i_read_held     (read_held),
    .i_addr          (o_addr),
    .i_cmd_alloc     (alloc_q),
    .i_cmd_alloc_read(cmd_alloc_read_q),
    .i_cmd_probe_miss(probe_miss_q),
    .i_cmd_sel       (cmd_sel_q),
    .i_cmd_idx       (cmd_idx_q),
    .i_cmd_addr      (cmd_addr_q),
    .o_mrd_taken     (mrd_taken_vec),
    .o_pick_sel      (pick_sel),
    .o_mrd_valid     (o_mrd_valid),
    .o_mrd           (o_mrd),
    .i_mrd_credit    (i_mrd_credit),
    .o_idle          (mrd_idle)
  );

  // Issue passes and write-backs
  pt_mshr_pass u_pass (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_pass_req   (pass_req),
    .i_install_req(install_req),
    .i_wb_req     (wb_req),
    .i_addr       (o_addr),
    .i_part       (part),
    .i_way        (o_resv_way),
    .i_dirty      (dirty),
    .i_victim     (victim),
    .i_line_whole (line_whole),
    .o_pass_taken (taken_q),
    .o_wb_done    (wb_done_vec),
    .o_rd_req     (rd_req[READER_PASS]),
    .o_rd_idx     (rd_idx[READER_PASS]),
    .i_rd_grant   (rd_grant[READER_PASS]),
    .i_line_valid (line_valid[READER_PASS]),
    .i_line_data  (line_data),
    .i_line_mask  (line_mask),
    .i_line_poison(line_poison),
    .o_mop_valid  (o_mop_valid),
    .i_mop_ready  (i_mop_ready),
    .o_mop        (o_mop),
    .o_wb_valid   (o_wb_valid),
    .i_wb_ready   (i_wb_ready),
    .o_wb         (o_wb)
  );

  // Answer the targets
  pt_mshr_answer u_answer (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_ans_req    (ans_req),
    .i_err        (err),
    .i_num_targets(num_targets),
    .i_targets    (targets),
    .o_ans_taken  (ans_taken_vec),
    .o_ans_done   (ans_done_vec),
    .o_rd_req     (rd_req[READER_ANSWER]),
    .o_rd_idx     (rd_idx[READER_ANSWER]),
    .i_rd_grant   (rd_grant[READER_ANSWER]),
    .i_line_valid (line_valid[READER_ANSWER]),
    .i_line_data  (line_data),
    .i_line_poison(line_poison),
    .o_ret_valid  (o_ret_valid),
    .i_ret_ready  (i_ret_ready),
    .o_ret        (o_ret)
  );

  // Report a memory read that completed with an error. The fill beat carries only an error
  // flag, so the syndrome shows it as SLVERR.
  always_comb begin
    err_addr = '0;
    for (int e = 0; e < NUM_MSHR; e++) begin
      if (fill_vec[e]) err_addr |= o_addr[e];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= |fill_error;
    end
  end

  // Load the report in every cycle, because only its valid bit waits for the error
  always_ff @(posedge i_clk) begin
    err_r          <= '0;
    err_r.kind     <= ERR_MEM_READ;
    err_r.set      <= addr_set(err_addr);
    err_r.addr     <= err_addr;
    err_r.syndrome <= SYNDROME_W'(AXI_RESP_SLVERR);
  end

  assign o_err_valid = err_valid_r;
  assign o_err       = err_r;

  // Mark entries in their first free cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_view;
    end
  end

  assign o_free = busy_q & ~busy_view;
  assign o_idle = !(|busy_view) && !o_ret_valid && !o_wb_valid && !o_mop_valid && mrd_idle;

`ifndef SYNTHESIS
  logic                     dup_addr;
  logic      [NUM_MSHR-1:0] addr_match;
  logic      [  WAIT_W-1:0] fwd_wait_r;
  logic                     fwd_cmd_qq;
  mshr_idx_t                cmd_idx_qq;
  logic      [  WAIT_W-1:0] rd_wait_r  [NUM_READERS];

  // Compare the command with every entry
  always_comb begin
    for (int e = 0; e < NUM_MSHR; e++) begin
      addr_match[e] = o_addr[e] == i_cmd.addr;
    end
  end

  // Look for two valid entries holding one line
  always_comb begin
    dup_addr = 1'b0;
    for (int i = 0; i < NUM_MSHR; i++) begin
      for (int j = i + 1; j < NUM_MSHR; j++) begin
        if (valid[i] && valid[j] && (o_addr[i] == o_addr[j])) dup_addr = 1'b1;
      end
    end
  end

  // Remember the forward of two cycles ago, whose halves may not have arrived yet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_cmd_qq <= 1'b0;
    end else begin
      fwd_cmd_qq <= fwd_cmd_q;
    end
    cmd_idx_qq <= cmd_idx_q;
  end

  // Count the cycles a forwarded half and a line read have waited
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_wait_r <= '0;
      for (int c = 0; c < NUM_READERS; c++) rd_wait_r[c] <= '0;
    end else begin
      fwd_wait_r <= ((fwd_expect_r != '0) && !i_fwd_valid) ? fwd_wait_r + 1'b1 : '0;
      for (int c = 0; c < NUM_READERS; c++) begin
        rd_wait_r[c] <= (rd_req[c] && !rd_grant[c]) ? rd_wait_r[c] + 1'b1 : '0;
      end
    end
  end

  a_one_entry_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !dup_addr);
  a_alloc_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && (i_cmd.cmd == MCMD_ALLOC) |-> o_alloc_ready && (i_cmd.idx == o_alloc_idx));
  a_alloc_new_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_alloc && !cmd_answer_only |-> !(|(o_valid & addr_match)));
  a_cmd_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid |-> i_cmd.cmd inside {MCMD_ALLOC, MCMD_MERGE_RD, MCMD_MERGE_WR,
                                        MCMD_PROBE_HIT, MCMD_PROBE_MISS, MCMD_FWD});
  a_merge_rd_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_merge_rd |-> o_rd_mergeable[i_cmd.idx] && !cmd_write &&
                       (o_addr[i_cmd.idx] == i_cmd.addr));
  a_merge_wr_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_merge_wr |-> o_wr_mergeable[i_cmd.idx] && cmd_write &&
                       (o_addr[i_cmd.idx] == i_cmd.addr));
  a_probe_result_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_probe_hit || cmd_probe_miss || cmd_fwd |-> o_valid[i_cmd.idx]);
  a_fill_waited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_valid |-> o_busy[i_fill.idx] && !(o_mrd_valid && (o_mrd.idx == i_fill.idx)) &&
                       !pick_sel[i_fill.idx]);
  a_mres_valid_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mres_valid |-> o_valid[i_mres.idx]);
  a_fwd_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fwd_valid |-> fwd_expect_r != '0);
  a_fwd_prompt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fwd_wait_r < WAIT_W'(FWD_WAIT_MAX));
  a_read_prompt_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_wait_r[READER_PASS] < WAIT_W'(READ_WAIT_MAX));
  a_read_prompt_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_wait_r[READER_ANSWER] < WAIT_W'(READ_WAIT_MAX));
  a_alloc_idx_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_ready |-> !o_busy[o_alloc_idx]);

  // The offered entry holds the line of its allocation
  a_offer_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_ready |-> offer == index_onehot(
      o_alloc_idx
  ));
  a_fwd_halves_later :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fwd_valid |-> !(fwd_cmd_q && (i_fwd.idx == cmd_idx_q)) &&
                      !(fwd_cmd_qq && (i_fwd.idx == cmd_idx_qq)));
  a_alloc_line_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_q |-> (o_valid[cmd_idx_q] == !(cmd_mem_err_q && !cmd_probing_q)) &&
                  (o_addr[cmd_idx_q] == cmd_addr_q));
`endif

endmodule
