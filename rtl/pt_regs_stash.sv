// Stash window registers

module pt_regs_stash
  import pt_pkg::*;
  import pt_regs_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Write strobes, already checked
  input logic                  i_wr_base_lo,
  input logic                  i_wr_base_hi,
  input logic                  i_wr_cfg,
  input logic [APB_DATA_W-1:0] i_wdata,

  // Value checks on i_wdata
  output logic o_base_lo_legal,
  output logic o_cfg_legal,

  // Read values
  output logic [APB_DATA_W-1:0] o_base_lo,
  output logic [APB_DATA_W-1:0] o_base_hi,
  output logic [APB_DATA_W-1:0] o_cfg,

  output stash_win_t o_win
);

  stash_win_t                   win_r;

  logic       [ BUF_SIZE_W-1:0] wr_buf_size;
  logic       [HDR_LINES_W-1:0] wr_hdr_lines;
  logic       [ NUM_BUFS_W-1:0] wr_num_bufs;
  logic                         wr_enable;
  logic                         hdr_lines_legal;
  logic                         cfg_base_aligned;
  logic                         lo_base_aligned;
  logic                         window_aligned;
  logic       [     ADDR_W-1:0] base_lo_nxt;
  logic       [     ADDR_W-1:0] base_hi_nxt;

  // Unpack the written word
  assign wr_buf_size  = i_wdata[STASH_BUF_SIZE_LSB+:BUF_SIZE_W];
  assign wr_hdr_lines = i_wdata[STASH_HDR_LINES_LSB+:HDR_LINES_W];
  assign wr_num_bufs  = i_wdata[STASH_NUM_BUFS_LSB+:NUM_BUFS_W];
  assign wr_enable    = i_wdata[STASH_EN_BIT];

  assign base_lo_nxt  = {win_r.base[ADDR_W-1:APB_DATA_W], i_wdata};
  assign base_hi_nxt  = {i_wdata[BASE_HI_W-1:0], win_r.base[APB_DATA_W-1:0]};

  // Check that a base is aligned to a buffer of 2 KiB << size
  function automatic logic base_aligned(input logic [BUF_MASK_W-1:0] base_low,
                                        input logic [BUF_SIZE_W-1:0] buf_size);
    logic [BUF_MASK_W-1:0] buf_bytes;
    buf_bytes = BUF_MASK_W'(1) << (MIN_BUF_LOG2 + 32'(buf_size));
    return (base_low & (buf_bytes - BUF_MASK_W'(1))) == '0;
  endfunction

  // Check written values
  assign cfg_base_aligned = base_aligned(win_r.base[BUF_MASK_W-1:0], wr_buf_size);
  assign hdr_lines_legal = (wr_hdr_lines != '0) && (wr_hdr_lines <= MAX_HDR_LINES);
  assign o_cfg_legal = hdr_lines_legal && (wr_num_bufs != '0) && (!wr_enable || cfg_base_aligned);

  // Moving the base of an enabled window must keep it aligned
  assign lo_base_aligned = base_aligned(base_lo_nxt[BUF_MASK_W-1:0], win_r.buf_size);
  assign o_base_lo_legal = !win_r.enable || lo_base_aligned;

  // Window registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_r.enable    <= 1'b0;
      win_r.base      <= '0;
      win_r.buf_size  <= '0;
      win_r.hdr_lines <= HDR_LINES_W'(1);
      win_r.num_bufs  <= NUM_BUFS_W'(1);
      win_r.part      <= '0;
    end else begin
      if (i_wr_base_lo) begin
        win_r.base <= base_lo_nxt;
      end else if (i_wr_base_hi) begin
        win_r.base <= base_hi_nxt;
      end
      if (i_wr_cfg) begin
        win_r.enable    <= wr_enable;
        win_r.buf_size  <= wr_buf_size;
        win_r.hdr_lines <= wr_hdr_lines;
        win_r.num_bufs  <= wr_num_bufs;
        win_r.part      <= i_wdata[STASH_PART_LSB+:PART_W];
      end
    end
  end

  // Read values
  always_comb begin
    o_base_lo                               = win_r.base[APB_DATA_W-1:0];
    o_base_hi                               = APB_DATA_W'(win_r.base[ADDR_W-1:APB_DATA_W]);
    o_cfg                                   = '0;
    o_cfg[STASH_BUF_SIZE_LSB+:BUF_SIZE_W]   = win_r.buf_size;
    o_cfg[STASH_HDR_LINES_LSB+:HDR_LINES_W] = win_r.hdr_lines;
    o_cfg[STASH_NUM_BUFS_LSB+:NUM_BUFS_W]   = win_r.num_bufs;
    o_cfg[STASH_PART_LSB+:PART_W]           = win_r.part;
    o_cfg[STASH_EN_BIT]                     = win_r.enable;
  end

  assign o_win          = win_r;

  // Invariants
  assign window_aligned = base_aligned(win_r.base[BUF_MASK_W-1:0], win_r.buf_size);

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_wr_base_lo, i_wr_base_hi, i_wr_cfg}
  ));

  a_hdr_lines_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (win_r.hdr_lines != '0) && (win_r.hdr_lines <= MAX_HDR_LINES));

  a_num_bufs_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_r.num_bufs != '0);

  a_enabled_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_r.enable |-> window_aligned);

endmodule
