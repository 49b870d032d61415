// MSHR pass and write-back reader

module pt_mshr_pass
  import pt_pkg::*;
  import pt_mshr_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Entries asking for a pass or a write-back, and their attributes
  input logic         [NUM_MSHR-1:0] i_pass_req,
  input logic         [NUM_MSHR-1:0] i_install_req,
  input logic         [NUM_MSHR-1:0] i_wb_req,
  input line_addr_t   [NUM_MSHR-1:0] i_addr,
  input part_t        [NUM_MSHR-1:0] i_part,
  input way_t         [NUM_MSHR-1:0] i_way,
  input logic         [NUM_MSHR-1:0] i_dirty,
  input victim_info_t [NUM_MSHR-1:0] i_victim,
  input logic         [NUM_MSHR-1:0] i_line_whole,

  // Entries whose pass or write-back was taken, and write-backs done
  output logic [NUM_MSHR-1:0] o_pass_taken,
  output logic [NUM_MSHR-1:0] o_wb_done,

  // Fill-buffer line reads
  output logic        o_rd_req,
  output mshr_idx_t   o_rd_idx,
  input  logic        i_rd_grant,
  input  logic        i_line_valid,
  input  line_data_t  i_line_data,
  input  line_mask_t  i_line_mask,
  input  word_flags_t i_line_poison,

  // Passes for the pipeline
  output logic o_mop_valid,
  input  logic i_mop_ready,
  output mop_t o_mop,

  // Lines for the write-back buffer
  output logic      o_wb_valid,
  input  logic      i_wb_ready,
  output wb_entry_t o_wb
);

  logic                        mop_free;
  logic                        line_to_mop;
  logic                        line_to_wb;
  logic                        wb_open;
  logic         [NUM_MSHR-1:0] reader_req;
  logic         [NUM_MSHR-1:0] reader_grant;
  logic         [NUM_MSHR-1:0] pass_taken_vec;
  logic         [NUM_MSHR-1:0] taken_q;
  mshr_idx_t                   reader_grant_idx;
  logic                        reader_any;
  logic                        reader_load;
  logic                        reader_advance;
  logic                        reader_needs_line;
  logic                        reader_dest_free;
  logic                        select_load;
  logic                        reader_valid_r;
  logic                        reader_is_wb_r;
  logic         [NUM_MSHR-1:0] reader_sel_r;
  mshr_idx_t                   reader_idx_r;
  mop_kind_e                   reader_kind_r;
  logic                        pend_is_wb_r;
  logic         [NUM_MSHR-1:0] pend_sel_r;
  mshr_idx_t                   pend_idx_r;
  logic         [NUM_MSHR-1:0] attr_sel;
  line_addr_t                  attr_addr;
  part_t                       attr_part;
  way_t                        attr_way;
  logic                        attr_dirty;
  victim_info_t                attr_victim;
  line_addr_t                  wb_addr;
  logic                        wb_whole;
  logic                        mop_valid_r;
  mop_t                        mop_r;
  logic                        wb_valid_r;
  wb_entry_t                   wb_r;
  logic         [NUM_MSHR-1:0] wb_sel_r;

  // Find where the fill buffer's line goes this cycle, and which outputs are free. A line
  // read is started only into an empty output, so the RAM read never waits for a ready.
  assign line_to_mop = i_line_valid && !pend_is_wb_r;
  assign line_to_wb = i_line_valid && pend_is_wb_r;
  assign mop_free = (!mop_valid_r || i_mop_ready) && !line_to_mop;

  // Pick the next pass or write-back. A write-back is picked only while its output is empty,
  // so it never waits in the reader for long and never holds up a pass behind it.
  assign wb_open = !wb_valid_r && !(reader_valid_r && reader_is_wb_r) && !line_to_wb;
  assign reader_req = (i_pass_req | (wb_open ? i_wb_req : '0)) & ~taken_q;
  assign reader_needs_line = reader_is_wb_r || (reader_kind_r == MOP_INSTALL);
  assign reader_dest_free = reader_is_wb_r ? (!wb_valid_r && !line_to_wb) :
                                             (!mop_valid_r && !line_to_mop);
  assign select_load = reader_valid_r && !reader_needs_line && mop_free;
  assign reader_advance = reader_valid_r && (reader_needs_line ? i_rd_grant : mop_free);
  assign reader_load = !reader_valid_r || reader_advance;

  pt_rr_arb #(
    .N(NUM_MSHR)
  ) u_reader_arb (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_req    (reader_req),
    .i_advance(reader_load),
    .o_grant  (reader_grant),
    .o_any    (reader_any)
  );

  assign pass_taken_vec   = reader_load ? reader_grant : '0;
  assign reader_grant_idx = onehot_index(reader_grant);

  // Tell the entry a cycle later that its pass or write-back was taken, and keep it out of the
  // pick meanwhile. Its result comes back several cycles later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_q <= '0;
    end else begin
      taken_q <= pass_taken_vec;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reader_valid_r <= 1'b0;
      reader_sel_r   <= '0;
    end else if (reader_load) begin
      reader_valid_r <= reader_any;
      reader_sel_r   <= reader_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reader_load && reader_any) begin
      reader_idx_r   <= reader_grant_idx;
      reader_is_wb_r <= |(reader_grant & i_wb_req);
      reader_kind_r  <= |(reader_grant & i_install_req) ? MOP_INSTALL : MOP_SELECT;
    end
  end

  // Read the line for an install or a write-back
  assign o_rd_req = reader_valid_r && reader_needs_line && reader_dest_free;
  assign o_rd_idx = reader_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_sel_r <= '0;
    end else if (i_rd_grant) begin
      pend_sel_r <= reader_sel_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_grant) begin
      pend_is_wb_r <= reader_is_wb_r;
      pend_idx_r   <= reader_idx_r;
    end
  end

  // Read the attributes of the entry a pass or write-back is loaded for. A select and a
  // write-back line can load in one cycle, so each has its own view. A select and a line for
  // the pass register never load together, so the early line valid chooses the entry and the
  // select, which waits for the pipeline's ready, reaches only the enables.
  assign attr_sel = line_to_mop ? pend_sel_r : reader_sel_r;

  always_comb begin
    wb_addr  = '0;
    wb_whole = 1'b0;
    for (int e = 0; e < NUM_MSHR; e++) begin
      if (pend_sel_r[e]) begin
        wb_addr |= i_addr[e];
        wb_whole |= i_line_whole[e];
      end
    end
  end

  always_comb begin
    attr_addr   = '0;
    attr_part   = '0;
    attr_way    = '0;
    attr_dirty  = 1'b0;
    attr_victim = '0;
    for (int e = 0; e < NUM_MSHR; e++) begin
      if (attr_sel[e]) begin
        attr_addr |= i_addr[e];
        attr_part |= i_part[e];
        attr_way |= i_way[e];
        attr_dirty |= i_dirty[e];
        attr_victim |= i_victim[e];
      end
    end
  end

  // Load the pass register: a select from the entry alone, an install with its line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mop_valid_r <= 1'b0;
    end else if (select_load || line_to_mop) begin
      mop_valid_r <= 1'b1;
    end else if (i_mop_ready) begin
      mop_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (select_load) begin
      mop_r.kind   <= MOP_SELECT;
      mop_r.idx    <= reader_idx_r;
      mop_r.addr   <= attr_addr;
      mop_r.part   <= attr_part;
      mop_r.way    <= attr_way;
      mop_r.dirty  <= attr_dirty;
      mop_r.poison <= '0;
      mop_r.victim <= '0;
      mop_r.data   <= '0;
    end else if (line_to_mop) begin
      mop_r.kind   <= MOP_INSTALL;
      mop_r.idx    <= pend_idx_r;
      mop_r.addr   <= attr_addr;
      mop_r.part   <= attr_part;
      mop_r.way    <= attr_way;
      mop_r.dirty  <= attr_dirty;
      mop_r.poison <= i_line_poison;
      mop_r.victim <= attr_victim;
      mop_r.data   <= i_line_data;
    end
  end

  assign o_mop_valid = mop_valid_r;
  assign o_mop       = mop_r;

  // Load the write-back register: the whole line once its data is complete, else the
  // written bytes alone
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r <= 1'b0;
      wb_sel_r   <= '0;
    end else if (line_to_wb) begin
      wb_valid_r <= 1'b1;
      wb_sel_r   <= pend_sel_r;
    end else if (i_wb_ready) begin
      wb_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (line_to_wb) begin
      wb_r.addr   <= wb_addr;
      wb_r.mask   <= wb_whole ? '1 : i_line_mask;
      wb_r.poison <= i_line_poison;
      wb_r.data   <= i_line_data;
    end
  end

  assign o_wb_done    = (wb_valid_r && i_wb_ready) ? wb_sel_r : '0;
  assign o_wb_valid   = wb_valid_r;
  assign o_wb         = wb_r;
  assign o_pass_taken = taken_q;

`ifndef SYNTHESIS
  // Send each line read to a free output
  a_line_one_dest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(select_load && line_to_mop) && !(line_to_mop && mop_valid_r && !i_mop_ready) &&
      !(line_to_wb && wb_valid_r && !i_wb_ready));

  // Hold every handshake until taken
  a_mop_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mop_valid && !i_mop_ready |=> o_mop_valid && $stable(
      o_mop
  ));
  a_wb_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wb_valid && !i_wb_ready |=> o_wb_valid && $stable(
      o_wb
  ));

  // A pass or write-back is taken once
  a_taken_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pass_taken_vec & taken_q) == '0);
`endif

endmodule
