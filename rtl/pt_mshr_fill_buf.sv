// MSHR fill buffers

module pt_mshr_fill_buf
  import pt_pkg::*;
  import pt_mshr_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Request bytes from P3
  input logic       i_wr_valid,
  input logic       i_wr_alloc,
  input mshr_idx_t  i_wr_idx,
  input line_mask_t i_wr_mask,
  input line_data_t i_wr_data,

  // Forwarded victim halves; the entry keeps the dirty flag
  input logic      i_fwd_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input mshr_fwd_t i_fwd,
  /* verilator lint_on UNUSEDSIGNAL */

  // Memory fill beats
  input logic       i_fill_valid,
  input mshr_idx_t  i_fill_idx,
  input logic       i_fill_beat,
  input half_data_t i_fill_data,

  // Line reads, one client granted a cycle, data in the next cycle
  input  logic        [NUM_READERS-1:0] i_rd_req,
  input  mshr_idx_t   [NUM_READERS-1:0] i_rd_idx,
  output logic        [NUM_READERS-1:0] o_rd_grant,
  output logic                          o_rd_starved,
  output logic        [NUM_READERS-1:0] o_line_valid,
  output line_data_t                    o_line_data,
  output line_mask_t                    o_line_mask,
  output word_flags_t                   o_line_poison
);

  localparam int unsigned HALF_BYTES = LINE_BYTES / 2;
  localparam int unsigned HALF_WORDS = WORDS_PER_LINE / 2;

  // Byte masks and poison flags in flops
  line_mask_t                    mask_r         [NUM_MSHR];
  word_flags_t                   poison_r       [NUM_MSHR];

  // Request-byte pipeline: S1 reads the old row, S2 merges and writes it
  logic                          s1_valid_r;
  logic                          s1_alloc_r;
  logic                          s1_fwd_r;
  logic                          s1_half_r;
  mshr_idx_t                     s1_idx_r;
  line_mask_t                    s1_mask_r;
  line_data_t                    s1_data_r;
  half_flags_t                   s1_poison_r;
  logic                          s1_rmw;
  logic                          s1_write;
  logic        [            1:0] s1_half_we;
  line_mask_t                    s1_keep;
  line_mask_t                    s1_entry_mask;
  word_flags_t                   s1_entry_words;
  logic                          s2_valid_r;
  logic        [            1:0] s2_half_we_r;
  mshr_idx_t                     s2_idx_r;
  line_mask_t                    s2_keep_r;
  line_data_t                    s2_data_r;
  line_data_t                    s2_row;

  // Fill beats, registered
  logic                          fill_valid_r;
  mshr_idx_t                     fill_idx_r;
  logic                          fill_beat_r;
  half_data_t                    fill_data_r;

  // RAM ports
  logic                          req_re;
  mshr_idx_t                     req_raddr;
  line_data_t                    req_rdata;
  logic                          mem_re;
  half_data_t                    mem_lo_rdata;
  half_data_t                    mem_hi_rdata;

  // Read arbitration
  logic                          port_busy;
  logic        [NUM_READERS-1:0] rd_hazard;
  logic        [NUM_READERS-1:0] rd_eligible;
  logic                          prefer_r;
  mshr_idx_t                     rd_idx;
  logic        [NUM_READERS-1:0] line_valid_r;
  line_mask_t  [NUM_READERS-1:0] rd_mask;
  word_flags_t [NUM_READERS-1:0] rd_poison;
  line_mask_t                    line_mask_r;
  word_flags_t                   line_poison_r;

  // Register P3 writes and forwarded halves into S1. The MSHR file keeps P3 writes away
  // while forwarded halves are due, so the two never meet. The request fields are taken in
  // every cycle without a forwarded half, so only the valid bits wait for the P3 decision.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_wr_valid || i_fwd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fwd_valid) begin
      s1_alloc_r  <= 1'b0;
      s1_fwd_r    <= 1'b1;
      s1_half_r   <= i_fwd.half;
      s1_idx_r    <= i_fwd.idx;
      s1_mask_r   <= '0;
      s1_data_r   <= {i_fwd.data, i_fwd.data};
      s1_poison_r <= i_fwd.poison;
    end else begin
      s1_alloc_r  <= i_wr_alloc;
      s1_fwd_r    <= 1'b0;
      s1_half_r   <= 1'b0;
      s1_idx_r    <= i_wr_idx;
      s1_mask_r   <= i_wr_mask;
      s1_data_r   <= i_wr_data;
      s1_poison_r <= '0;
    end
  end

  // Pick the bytes S2 keeps from the old row. A merge keeps what it does not write, and a
  // forwarded half keeps the entry's own bytes.
  assign s1_entry_mask  = mask_r[s1_idx_r];
  assign s1_entry_words = full_words(s1_entry_mask);
  assign s1_rmw         = s1_valid_r && !s1_alloc_r;
  assign s1_write       = s1_valid_r && !(s1_alloc_r && (s1_mask_r == '0));

  always_comb begin
    if (s1_alloc_r) begin
      s1_keep = '0;
    end else if (s1_fwd_r) begin
      s1_keep = s1_entry_mask;
    end else begin
      s1_keep = ~s1_mask_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_write;
    end
  end

  // Write both halves for a request, or only the forwarded half
  assign s1_half_we = s1_fwd_r ? {s1_half_r, !s1_half_r} : 2'b11;

  always_ff @(posedge i_clk) begin
    if (s1_write) begin
      s2_half_we_r <= s1_half_we;
      s2_idx_r     <= s1_idx_r;
      s2_keep_r    <= s1_keep;
      s2_data_r    <= s1_data_r;
    end
  end

  // Update the masks and poison flags at S1. A forwarded half fills every byte the entry
  // does not hold, and its poison stays on words the entry has not fully written.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < NUM_MSHR; e++) begin
        mask_r[e]   <= '0;
        poison_r[e] <= '0;
      end
    end else if (s1_valid_r) begin
      if (s1_alloc_r) begin
        mask_r[s1_idx_r]   <= s1_mask_r;
        poison_r[s1_idx_r] <= '0;
      end else if (s1_fwd_r && !s1_half_r) begin
        mask_r[s1_idx_r][0+:HALF_BYTES] <= '1;
        poison_r[s1_idx_r][0+:HALF_WORDS] <= poison_r[s1_idx_r][0+:HALF_WORDS] |
            (s1_poison_r & ~s1_entry_words[0+:HALF_WORDS]);
      end else if (s1_fwd_r) begin
        mask_r[s1_idx_r][HALF_BYTES+:HALF_BYTES] <= '1;
        poison_r[s1_idx_r][HALF_WORDS+:HALF_WORDS] <= poison_r[s1_idx_r][HALF_WORDS+:HALF_WORDS] |
            (s1_poison_r & ~s1_entry_words[HALF_WORDS+:HALF_WORDS]);
      end else begin
        mask_r[s1_idx_r]   <= s1_entry_mask | s1_mask_r;
        poison_r[s1_idx_r] <= poison_r[s1_idx_r] & ~full_words(s1_mask_r);
      end
    end
  end

  // Merge the old row at S2
  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      s2_row[b*8+:8] = s2_keep_r[b] ? req_rdata[b*8+:8] : s2_data_r[b*8+:8];
    end
  end

  // Register fill beats before they are written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid_r <= 1'b0;
    end else begin
      fill_valid_r <= i_fill_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fill_valid) begin
      fill_idx_r  <= i_fill_idx;
      fill_beat_r <= i_fill_beat;
      fill_data_r <= i_fill_data;
    end
  end

  // Grant the read port. A read-modify-write at S1 owns it, and an entry with a write still
  // in flight is not read until the write is done.
  assign port_busy = s1_rmw;

  always_comb begin
    for (int c = 0; c < NUM_READERS; c++) begin
      rd_hazard[c] = (s1_valid_r && (i_rd_idx[c] == s1_idx_r)) ||
          (s2_valid_r && (i_rd_idx[c] == s2_idx_r)) ||
          (fill_valid_r && (i_rd_idx[c] == fill_idx_r));
      rd_eligible[c] = i_rd_req[c] && !rd_hazard[c] && !port_busy;
    end
    o_rd_grant = '0;
    if (rd_eligible[READER_ANSWER] && (prefer_r || !rd_eligible[READER_PASS])) begin
      o_rd_grant[READER_ANSWER] = 1'b1;
    end else if (rd_eligible[READER_PASS]) begin
      o_rd_grant[READER_PASS] = 1'b1;
    end
  end

  assign o_rd_starved = port_busy && |(i_rd_req & ~rd_hazard);
  assign rd_idx       = o_rd_grant[READER_ANSWER] ? i_rd_idx[READER_ANSWER] : i_rd_idx[READER_PASS];

  // Alternate between the clients while both wait
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_r <= 1'b0;
    end else if (|o_rd_grant) begin
      prefer_r <= o_rd_grant[READER_PASS];
    end
  end

  // Take the mask and poison with the read, since the data follows a cycle later. Both
  // clients' entries are looked up before the grant, which only picks one.
  always_comb begin
    for (int c = 0; c < NUM_READERS; c++) begin
      rd_mask[c]   = mask_r[i_rd_idx[c]];
      rd_poison[c] = poison_r[i_rd_idx[c]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r <= '0;
    end else begin
      line_valid_r <= o_rd_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_rd_grant[READER_ANSWER]) begin
      line_mask_r   <= rd_mask[READER_ANSWER];
      line_poison_r <= rd_poison[READER_ANSWER];
    end else if (o_rd_grant[READER_PASS]) begin
      line_mask_r   <= rd_mask[READER_PASS];
      line_poison_r <= rd_poison[READER_PASS];
    end
  end

  // Request bytes, one RAM a half, so the two halves of a forward never collide
  assign req_re    = s1_rmw || (|o_rd_grant);
  assign req_raddr = s1_rmw ? s1_idx_r : rd_idx;

  pt_ram_1r1w #(
    .DEPTH(NUM_MSHR),
    .WIDTH(HALF_W)
  ) u_req_lo_ram (
    .i_clk  (i_clk),
    .i_re   (req_re),
    .i_raddr(req_raddr),
    .o_rdata(req_rdata[0+:HALF_W]),
    .i_we   (s2_valid_r && s2_half_we_r[0]),
    .i_waddr(s2_idx_r),
    .i_wdata(s2_row[0+:HALF_W])
  );

  pt_ram_1r1w #(
    .DEPTH(NUM_MSHR),
    .WIDTH(HALF_W)
  ) u_req_hi_ram (
    .i_clk  (i_clk),
    .i_re   (req_re),
    .i_raddr(req_raddr),
    .o_rdata(req_rdata[HALF_W+:HALF_W]),
    .i_we   (s2_valid_r && s2_half_we_r[1]),
    .i_waddr(s2_idx_r),
    .i_wdata(s2_row[HALF_W+:HALF_W])
  );

  // Memory data, one RAM a half
  assign mem_re = |o_rd_grant;

  pt_ram_1r1w #(
    .DEPTH(NUM_MSHR),
    .WIDTH(HALF_W)
  ) u_mem_lo_ram (
    .i_clk  (i_clk),
    .i_re   (mem_re),
    .i_raddr(rd_idx),
    .o_rdata(mem_lo_rdata),
    .i_we   (fill_valid_r && !fill_beat_r),
    .i_waddr(fill_idx_r),
    .i_wdata(fill_data_r)
  );

  pt_ram_1r1w #(
    .DEPTH(NUM_MSHR),
    .WIDTH(HALF_W)
  ) u_mem_hi_ram (
    .i_clk  (i_clk),
    .i_re   (mem_re),
    .i_raddr(rd_idx),
    .o_rdata(mem_hi_rdata),
    .i_we   (fill_valid_r && fill_beat_r),
    .i_waddr(fill_idx_r),
    .i_wdata(fill_data_r)
  );

  // Assemble the line: request bytes where the mask is set, memory bytes elsewhere
  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (line_mask_r[b]) begin
        o_line_data[b*8+:8] = req_rdata[b*8+:8];
      end else if (b < HALF_BYTES) begin
        o_line_data[b*8+:8] = mem_lo_rdata[b*8+:8];
      end else begin
        o_line_data[b*8+:8] = mem_hi_rdata[(b-HALF_BYTES)*8+:8];
      end
    end
  end

  assign o_line_valid  = line_valid_r;
  assign o_line_mask   = line_mask_r;
  assign o_line_poison = line_poison_r;

`ifndef SYNTHESIS
  a_one_write_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wr_valid && i_fwd_valid));
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rd_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rd_grant & ~i_rd_req) == '0);
  a_rmw_not_chained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_rmw && s2_valid_r && (s1_idx_r == s2_idx_r) |-> (s1_half_we & s2_half_we_r) == '0);
`endif

endmodule
