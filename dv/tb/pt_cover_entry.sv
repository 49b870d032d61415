// MSHR entry cover points

module pt_cover_entry
  import pt_pkg::*;
(
  input logic       i_clk,
  input logic       i_rst_n,
  input logic       i_alloc,
  input logic       i_fill,
  input logic       i_fill_beat,
  input logic       i_fill_err,
  input logic       i_mres,
  input mres_kind_e i_mres_kind,
  input logic       i_dirty
);

  // Errors of each fill beat since allocation
  logic [1:0] beat_err_r;
  logic [1:0] beat_seen_r;
  logic [1:0] beat_err;
  logic [1:0] beat_seen;

  always_comb begin
    beat_err  = beat_err_r;
    beat_seen = beat_seen_r;
    if (i_fill) begin
      beat_seen[i_fill_beat] = 1'b1;
      beat_err[i_fill_beat]  = i_fill_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_alloc) begin
      beat_err_r  <= '0;
      beat_seen_r <= '0;
    end else begin
      beat_err_r  <= beat_err;
      beat_seen_r <= beat_seen;
    end
  end

  c_no_way_clean :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mres && i_mres_kind == MRES_NO_WAY && !i_dirty);
  c_no_way_dirty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mres && i_mres_kind == MRES_NO_WAY && i_dirty);
  c_fill_error_merged :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_fill && i_fill_err && i_dirty);
  c_fill_error_beat1_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill && beat_seen == 2'b11 && beat_seen_r != 2'b11 && beat_err == 2'b10);

endmodule

bind pt_mshr_entry pt_cover_entry u_cover (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_alloc    (i_alloc),
  .i_fill     (i_fill),
  .i_fill_beat(i_fill_beat),
  .i_fill_err (i_fill_err),
  .i_mres     (i_mres),
  .i_mres_kind(i_mres_kind),
  .i_dirty    (dirty_r)
);
