// Reorder buffer answer properties

module rob_props
  import pt_pkg::*;
  import pt_ingress_pkg::*;
(
  input logic                      i_clk,
  input logic                      i_rst_n,
  input logic         [   ROB_W:0] o_free_slots,
  input rob_ptr_t                  o_alloc_ptr,
  input burst_idx_t                o_alloc_burst,
  input logic                      o_desc_full,
  input logic                      i_alloc_valid,
  input burst_lines_t              i_alloc_lines,
  input rob_burst_t                i_alloc_desc,
  input logic                      i_own_valid,
  input logic         [ ROB_W-1:0] i_own_slot,
  input burst_idx_t                i_own_burst,
  input logic                      i_rd_valid,
  input rd_resp_t                  i_rd,
  input logic                      o_rvalid,
  input logic                      i_rready,
  input logic         [S_ID_W-1:0] o_rid,
  input logic                      o_rlast,
  input logic                      load_take,
  input burst_idx_t                load_index,
  input rob_burst_t                load_desc,
  input logic                      issue,
  input logic                      beat_last,
  input burst_idx_t                cur_index_r
);

  localparam int unsigned BURSTS = MAX_RD_OUT;
  localparam int unsigned COUNT_W = BURST_IDX_W + 2;

  logic                                   started_r = 1'b0;
  logic       [   BURSTS-1:0]             held_r;
  logic       [   BURSTS-1:0]             young_r;
  logic       [   BURSTS-1:0]             line_r;
  logic       [   BURSTS-1:0]             owned_r;
  logic       [   BURSTS-1:0]             own_young_r;
  logic       [   BURSTS-1:0][       1:0] halves_r;
  logic       [   BURSTS-1:0]             loaded_r;
  rob_ptr_t   [   BURSTS-1:0]             slot_r;
  logic       [   BURSTS-1:0][S_ID_W-1:0] id_of_r;
  logic       [   S_ID_W-1:0]             chosen_id;
  logic       [  COUNT_W-1:0]             id_allocs_r;
  logic       [  COUNT_W-1:0]             id_loads_r;
  logic                                   track_r;
  logic                                   track_gone_r;
  burst_idx_t                             track_idx_r;
  logic       [  COUNT_W-1:0]             track_seq_r;
  logic                                   track_loaded_r;
  logic                                   load_chosen;
  logic                                   r_open_r;
  logic       [   S_ID_W-1:0]             r_open_id_r;
  logic       [AXI_LEN_W-1:0]             beats_r;
  logic       [AXI_LEN_W-1:0]             len_r;
  // Left undriven, so the prover sets them freely in every cycle
  logic                                   pick_free;
  burst_idx_t                             resp_burst;

  // Hold an ID, chosen freely at the start
  always_ff @(posedge i_clk) chosen_id <= chosen_id;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // Environment: reset first. Bursts are INCR, 16 bytes a beat, one to four beats in one
  // line, or errors with no line, of two IDs. A burst is allocated with room, its line
  // request is sent a cycle later or after, and each half of its line comes back once, two
  // cycles after the request or later. The slot is named by the burst it belongs to.
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_rst_n) begin
      assume (!i_alloc_valid || (!o_desc_full && (ROB_W + 1)'(i_alloc_lines) <= o_free_slots));
      assume (i_alloc_desc.id[S_ID_W-1:1] == '0);
      assume (i_alloc_desc.burst == AXI_BURST_INCR);
      assume (i_alloc_desc.size == SIZE_W'(4));
      assume (i_alloc_desc.len[AXI_LEN_W-1:2] == '0);
      assume (i_alloc_desc.addr[OFFSET_W-1:0] == '0);
      assume (i_alloc_desc.slot == o_alloc_ptr);
      assume (i_alloc_desc.second == o_alloc_ptr + 1'b1);
      assume (!i_alloc_desc.crosses);
      assume (i_alloc_lines == (i_alloc_desc.err ? '0 : LINES_W'(1)));
      assume (!i_own_valid || (held_r[i_own_burst] && line_r[i_own_burst] &&
          !owned_r[i_own_burst] && !young_r[i_own_burst] &&
          i_own_slot == slot_r[i_own_burst][ROB_W-1:0]));
      assume (!i_rd_valid || (held_r[resp_burst] && owned_r[resp_burst] &&
          !own_young_r[resp_burst] && !halves_r[resp_burst][i_rd.half] &&
          i_rd.slot == slot_r[resp_burst][ROB_W-1:0]));
    end
  end

  // Follow every burst from allocation to its load into the beat engine
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r      <= '0;
      young_r     <= '0;
      owned_r     <= '0;
      own_young_r <= '0;
      loaded_r    <= '0;
    end else begin
      young_r     <= '0;
      own_young_r <= '0;
      for (int unsigned b = 0; b < BURSTS; b++) begin
        if (i_alloc_valid && o_alloc_burst == BURST_IDX_W'(b)) begin
          held_r[b]   <= 1'b1;
          young_r[b]  <= 1'b1;
          line_r[b]   <= !i_alloc_desc.err;
          owned_r[b]  <= 1'b0;
          halves_r[b] <= '0;
          loaded_r[b] <= 1'b0;
          slot_r[b]   <= o_alloc_ptr;
          id_of_r[b]  <= i_alloc_desc.id;
        end else begin
          if (i_own_valid && i_own_burst == BURST_IDX_W'(b)) begin
            owned_r[b]     <= 1'b1;
            own_young_r[b] <= 1'b1;
          end
          if (i_rd_valid && resp_burst == BURST_IDX_W'(b)) begin
            halves_r[b][i_rd.half] <= 1'b1;
          end
          if (load_take && load_index == BURST_IDX_W'(b)) begin
            loaded_r[b] <= 1'b1;
          end
          if (issue && beat_last && cur_index_r == BURST_IDX_W'(b)) begin
            held_r[b] <= 1'b0;
          end
        end
      end
    end
  end

  // Count the chosen ID's allocations and loads, and follow one of its bursts, chosen
  // freely, with its place among them
  assign load_chosen = load_take && track_r && !track_gone_r && load_index == track_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_allocs_r    <= '0;
      id_loads_r     <= '0;
      track_r        <= 1'b0;
      track_gone_r   <= 1'b0;
      track_loaded_r <= 1'b0;
    end else begin
      if (i_alloc_valid && i_alloc_desc.id == chosen_id) begin
        id_allocs_r <= id_allocs_r + 1'b1;
      end
      if (load_take && id_of_r[load_index] == chosen_id) begin
        id_loads_r <= id_loads_r + 1'b1;
      end
      if (i_alloc_valid && i_alloc_desc.id == chosen_id && !track_r && pick_free) begin
        track_r     <= 1'b1;
        track_idx_r <= o_alloc_burst;
        track_seq_r <= id_allocs_r;
      end
      if (load_chosen) begin
        track_loaded_r <= 1'b1;
      end
      if (track_r && i_alloc_valid && o_alloc_burst == track_idx_r) begin
        track_gone_r <= 1'b1;
      end
    end
  end

  // Count the beats of the burst in the beat engine
  always_ff @(posedge i_clk) begin
    if (load_take) begin
      beats_r <= '0;
      len_r   <= load_desc.len;
    end else if (issue) begin
      beats_r <= beats_r + 1'b1;
    end
  end

  // Follow the R channel burst by burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_open_r <= 1'b0;
    end else if (o_rvalid && i_rready) begin
      r_open_r <= !o_rlast;
    end
    if (o_rvalid && i_rready) begin
      r_open_id_r <= o_rid;
    end
  end

  // A burst is loaded once, while held, with its own descriptor, after every older burst of
  // its ID; it gives exactly len + 1 beats, the last one marked, and R never interleaves IDs
  a_load_held :
  assert property (@(posedge i_clk) !i_rst_n || !load_take ||
      (held_r[load_index] && !young_r[load_index] && !loaded_r[load_index]));
  a_load_desc :
  assert property (@(posedge i_clk) !i_rst_n || !load_take ||
      (load_desc.slot == slot_r[load_index] && load_desc.id == id_of_r[load_index]));
  a_load_once :
  assert property (@(posedge i_clk) !i_rst_n || !load_chosen || !track_loaded_r);
  a_same_id_order :
  assert property (@(posedge i_clk) !i_rst_n || !load_chosen || id_loads_r == track_seq_r);
  a_beat_count :
  assert property (@(posedge i_clk) !i_rst_n || !issue || beat_last == (beats_r == len_r));
  a_r_no_interleave :
  assert property (@(posedge i_clk) !i_rst_n || !o_rvalid || !r_open_r || o_rid == r_open_id_r);

endmodule

bind pt_rob rob_props u_props (.*);
