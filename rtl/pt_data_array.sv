// Data array

module pt_data_array
  import pt_pkg::*;
  import pt_data_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // One operation a cycle; the pipeline keeps each bank's busy time
  input logic i_dop_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input dop_t i_dop,
  /* verilator lint_on UNUSEDSIGNAL */

  // One corrected half a cycle, DATA_RD_LAT and DATA_RD_LAT + 1 cycles after a read
  output logic  o_dres_valid,
  output dres_t o_dres,

  // Error injection on the next row written, and uncorrectable and corrected words
  /* verilator lint_off UNUSEDSIGNAL */
  input  inj_t                       i_inj,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                       o_inj_now,
  output logic     [      LANES-1:0] o_err_valid,
  output err_rep_t [      LANES-1:0] o_err,
  output logic     [CORRECTED_W-1:0] o_corrected,

  // Reads for a requester that have finished, and which of them found a poisoned word
  output logic        o_read_done,
  output logic        o_poison_valid,
  output poison_rep_t o_poison
);

  // Pipeline stages after the command cycle: 1 reads row 1, 2 and 3 hold the raw rows, 3 and 4
  // hold the corrected rows and write back a partial write
  localparam int unsigned NUM_STAGES = 4;

  data_cmd_t                                     cmd;
  logic                                          cmd_valid;
  logic         [   NUM_STAGES:1]                stage_valid_r;
  data_cmd_t    [   NUM_STAGES:1]                stage_r;
  logic         [   NUM_STAGES:1]                stage_read;
  logic         [ NUM_STAGES-1:1]                stage_fetch;
  logic         [   NUM_STAGES:1]                stage_partial;
  line_write_t                                   line_in;
  line_write_t  [ NUM_STAGES-1:1]                line_r;
  row_write_t                                    row4_r;

  bank_access_t [ NUM_ACCESS-1:0]                access;
  bank_access_t [ NUM_ACCESS-1:0]                access_next;
  ecc_data_t    [ NUM_ACCESS-1:0][ROW_WORDS-1:0] enc_data;
  row_flags_t   [ NUM_ACCESS-1:0]                enc_poison;
  ecc_check_t                                    enc_check      [NUM_ACCESS][ROW_WORDS];
  row_t         [ NUM_ACCESS-1:0]                enc_row;
  row_t         [  NUM_BANKS-1:0]                bank_rdata;

  // Error injection
  row_flip_t                                     inj_flip_r;
  logic                                          inj_live_r;
  logic                                          inj_taken_r;
  logic         [ NUM_ACCESS-1:0]                row_written;
  logic         [ NUM_ACCESS-1:0]                inj_flip_sel;
  logic         [ NUM_ACCESS-1:0]                inj_pick;
  row_flip_t    [ NUM_ACCESS-1:0]                inj_row_flip;
  logic                                          inject;
  row_flip_t                                     inj_flip_nxt;
  logic                                          inj_taken_nxt;
  logic                                          row1_flip_next;

  row_t         [      LANES-1:0]                raw_r;
  row_decoded_t [      LANES-1:0]                dec;
  row_decoded_t [      LANES-1:0]                dec_r;
  row_write_t   [      LANES-1:0]                merge_write;
  half_data_t   [      LANES-1:0]                merge_data;
  row_flags_t   [      LANES-1:0]                merge_poison;

  // Error reports, corrected words and poisoned reads
  logic         [      LANES-1:0]                lane_valid;
  logic         [      LANES-1:0]                lane_ue;
  data_cmd_t    [      LANES-1:0]                lane_cmd;
  row_count_t   [      LANES-1:0]                lane_ue_count;
  row_count_t   [      LANES-1:0]                lane_corrected;
  ecc_check_t   [      LANES-1:0]                lane_syndrome;
  err_rep_t     [      LANES-1:0]                lane_report;
  logic         [      LANES-1:0]                lane_ue_r;
  err_rep_t     [      LANES-1:0]                lane_report_r;
  logic         [CORRECTED_W-1:0]                corrected_r;
  logic                                          half0_ue_r;
  logic                                          read_done;
  logic                                          read_done_r;
  logic                                          poison_valid_r;
  poison_rep_t                                   poison_r;

  // Decode the command
  assign cmd_valid = i_dop_valid && (i_dop.kind inside {DOP_READ, DOP_WRITE, DOP_WRITE_PARTIAL});

  always_comb begin
    cmd.kind       = i_dop.kind;
    cmd.bank       = i_dop.set[BANK_W-1:0];
    cmd.row_base   = {i_dop.set[SET_W-1:BANK_W], i_dop.way};
    cmd.addr       = i_dop.addr;
    cmd.dst        = i_dop.dst;
    cmd.port       = i_dop.port;
    cmd.slot       = i_dop.slot;
    cmd.dirty      = i_dop.dirty;
    cmd.writeback  = i_dop.writeback;
    line_in.wmask  = i_dop.wmask;
    line_in.poison = i_dop.poison;
    line_in.wdata  = i_dop.wdata;
  end

  always_comb begin
    for (int unsigned s = 1; s <= NUM_STAGES; s++) begin
      stage_read[s]    = stage_valid_r[s] && (stage_r[s].kind == DOP_READ);
      stage_partial[s] = stage_valid_r[s] && (stage_r[s].kind == DOP_WRITE_PARTIAL);
    end
  end

  assign stage_fetch = stage_read[NUM_STAGES-1:1] | stage_partial[NUM_STAGES-1:1];

  // Advance the command stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
      stage_r       <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[NUM_STAGES-1:1], cmd_valid};
      stage_r       <= {stage_r[NUM_STAGES-1:1], cmd};
    end
  end

  // Keep write data only as long as each kind needs it
  always_ff @(posedge i_clk) begin
    if (cmd_valid && (i_dop.kind == DOP_WRITE_PARTIAL)) begin
      line_r[1] <= line_in;
    end
    if (stage_partial[1]) begin
      line_r[2] <= line_r[1];
    end
    if (stage_partial[2]) begin
      line_r[3] <= line_r[2];
    end
    if (stage_partial[3]) begin
      row4_r <= row_write(line_r[3], 1'b1);
    end
  end

  // Row accesses: the new command's row 0, the previous command's row 1, and the merged rows
  // of a partial write. Row 0 reaches the macro pins in the command's own cycle, encoded if
  // it is written, so i_dop must come from a register with little logic after it. Row 1 is
  // encoded in the command's cycle as well and goes to a register at its bank, which drives
  // the macro in the next cycle.
  always_comb begin
    enc_data[SRC_ROW0]     = line_in.wdata[ROW_DATA_W-1:0];
    enc_poison[SRC_ROW0]   = line_in.poison[ROW_WORDS-1:0];
    enc_data[SRC_ROW1]     = line_in.wdata[ROW_DATA_W+:ROW_DATA_W];
    enc_poison[SRC_ROW1]   = line_in.poison[ROW_WORDS+:ROW_WORDS];
    enc_data[SRC_MERGE0]   = merge_data[0];
    enc_poison[SRC_MERGE0] = merge_poison[0];
    enc_data[SRC_MERGE1]   = merge_data[1];
    enc_poison[SRC_MERGE1] = merge_poison[1];
  end

  always_comb begin
    access[SRC_ROW0].valid   = cmd_valid;
    access[SRC_ROW0].write   = (i_dop.kind == DOP_WRITE);
    access[SRC_ROW0].bank    = cmd.bank;
    access[SRC_ROW0].row     = {cmd.row_base, 1'b0};

    access[SRC_ROW1].valid   = stage_valid_r[1];
    access[SRC_ROW1].write   = (stage_r[1].kind == DOP_WRITE);
    access[SRC_ROW1].bank    = stage_r[1].bank;
    access[SRC_ROW1].row     = {stage_r[1].row_base, 1'b1};

    access[SRC_MERGE0].valid = stage_partial[3];
    access[SRC_MERGE0].write = 1'b1;
    access[SRC_MERGE0].bank  = stage_r[3].bank;
    access[SRC_MERGE0].row   = {stage_r[3].row_base, 1'b0};

    access[SRC_MERGE1].valid = stage_partial[4];
    access[SRC_MERGE1].write = 1'b1;
    access[SRC_MERGE1].bank  = stage_r[4].bank;
    access[SRC_MERGE1].row   = {stage_r[4].row_base, 1'b1};

    for (int unsigned s = 0; s < NUM_ACCESS; s++) begin
      access[s].wdata = enc_row[s];
    end
    access[SRC_ROW1].wdata = '0;
  end

  // Announce row 1 and the merged rows to the banks a cycle ahead. Row 1 carries its encoded
  // data with the flips it will take: the arming and the rows written in the next cycle are
  // all known now.
  always_comb begin
    access_next                   = '0;
    access_next[SRC_ROW1].valid   = cmd_valid;
    access_next[SRC_ROW1].write   = i_dop.kind == DOP_WRITE;
    access_next[SRC_ROW1].bank    = cmd.bank;
    access_next[SRC_ROW1].row     = {cmd.row_base, 1'b1};
    access_next[SRC_ROW1].wdata   = enc_row[SRC_ROW1];
    access_next[SRC_MERGE0].valid = stage_partial[2];
    access_next[SRC_MERGE0].bank  = stage_r[2].bank;
    access_next[SRC_MERGE1].valid = stage_partial[3];
    access_next[SRC_MERGE1].bank  = stage_r[3].bank;
  end

  // Take the armed flip mask in a register stage of its own
  assign inj_flip_nxt  = inj_flip(i_inj.bit_a, i_inj.bit_b, i_inj.two_bits);
  assign inj_taken_nxt = inj_live_r && (inj_taken_r || inject);

  always_ff @(posedge i_clk) begin
    inj_flip_r <= inj_flip_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_live_r  <= 1'b0;
      inj_taken_r <= 1'b0;
    end else begin
      inj_live_r  <= i_inj.arm;
      inj_taken_r <= inj_taken_nxt;
    end
  end

  // Pick the flips of the next cycle's row 1 by the rule below, from the values that the
  // registers will hold then: row 1 takes them when it is a write and no merged row is
  // written beside it
  assign row1_flip_next = i_inj.arm && !inj_taken_nxt && cmd_valid && (i_dop.kind == DOP_WRITE) &&
      !stage_partial[2] && !stage_partial[3];

  // Pick the row to corrupt. Rows written in one cycle belong to different commands, and the
  // oldest command's row counts as written first. The new command's row 0 gets the flips
  // whenever no older row is written, also when it is not a write, so that the wide flip
  // select never waits for the command's decode.
  always_comb begin
    for (int unsigned s = 0; s < NUM_ACCESS; s++) begin
      row_written[s] = access[s].valid && access[s].write;
    end
    inj_flip_sel[SRC_MERGE1] = row_written[SRC_MERGE1];
    inj_flip_sel[SRC_MERGE0] = row_written[SRC_MERGE0] && !row_written[SRC_MERGE1];
    inj_flip_sel[SRC_ROW1]   = row_written[SRC_ROW1] && !row_written[SRC_MERGE1] &&
        !row_written[SRC_MERGE0];
    inj_flip_sel[SRC_ROW0]   = !row_written[SRC_MERGE1] && !row_written[SRC_MERGE0] &&
        !row_written[SRC_ROW1];
    inj_flip_sel = inj_flip_sel & {NUM_ACCESS{inj_live_r && !inj_taken_r}};
    inj_pick = inj_flip_sel & row_written;
    for (int unsigned s = 0; s < NUM_ACCESS; s++) begin
      inj_row_flip[s] = inj_flip_r & {BANK_ROW_W{inj_flip_sel[s]}};
    end
  end

  assign inject    = |inj_pick;
  assign o_inj_now = inject;

  // Encode every written row. A poisoned word gets every check bit inverted, so it reads
  // back as uncorrectable. The injected flips join the data after the encoder and the
  // inversion term beside it, so they add one XOR to the row.
  for (genvar s = 0; s < NUM_ACCESS; s++) begin : g_enc_src
    row_flip_t flip;

    // Row 1 is written in the next cycle and takes that cycle's flips
    assign flip = (s == SRC_ROW1) ? (inj_flip_nxt & {BANK_ROW_W{row1_flip_next}}) :
        inj_row_flip[s];

    for (genvar w = 0; w < ROW_WORDS; w++) begin : g_enc_word
      ecc_check_t check_flip;

      pt_secded_enc u_enc (
        .i_data (enc_data[s][w]),
        .o_check(enc_check[s][w])
      );

      assign check_flip = {ECC_CHECK_W{enc_poison[s][w]}} ^
          flip[ROW_DATA_W+w*ECC_CHECK_W+:ECC_CHECK_W];
      assign enc_row[s][w*ECC_DATA_W+:ECC_DATA_W] = enc_data[s][w] ^ flip[w*ECC_DATA_W+:ECC_DATA_W];
      assign enc_row[s][ROW_DATA_W+w*ECC_CHECK_W+:ECC_CHECK_W] = enc_check[s][w] ^ check_flip;
    end
  end

  // Banks
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    pt_data_bank #(
      .BANK(bank_t'(b))
    ) u_bank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_access     (access),
      .i_access_next(access_next),
      .o_rdata      (bank_rdata[b])
    );
  end

  // Capture the raw rows: lane 0 takes row 0, lane 1 takes row 1 a cycle later
  always_ff @(posedge i_clk) begin
    if (stage_fetch[1]) begin
      raw_r[0] <= bank_rdata[stage_r[1].bank];
    end
    if (stage_fetch[2]) begin
      raw_r[1] <= bank_rdata[stage_r[2].bank];
    end
  end

  // Correct both lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar w = 0; w < ROW_WORDS; w++) begin : g_dec_word
      pt_secded_dec u_dec (
        .i_data         (raw_r[lane][w*ECC_DATA_W+:ECC_DATA_W]),
        .i_check        (raw_r[lane][ROW_DATA_W+w*ECC_CHECK_W+:ECC_CHECK_W]),
        .o_data         (dec[lane].data[w*ECC_DATA_W+:ECC_DATA_W]),
        .o_corrected    (dec[lane].corrected[w]),
        .o_uncorrectable(dec[lane].poison[w]),
        .o_syndrome     (dec[lane].syndrome[w])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_fetch[2]) begin
      dec_r[0] <= dec[0];
    end
    if (stage_fetch[3]) begin
      dec_r[1] <= dec[1];
    end
  end

  // Merge a partial write over the corrected old row. An old uncorrectable word stays
  // poisoned unless every one of its bytes is overwritten.
  assign merge_write[0] = row_write(line_r[3], 1'b0);
  assign merge_write[1] = row4_r;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned byte_index = 0; byte_index < ROW_BYTES; byte_index++) begin
        merge_data[lane][8*byte_index+:8] = merge_write[lane].wmask[byte_index] ?
            merge_write[lane].wdata[8*byte_index+:8] : dec_r[lane].data[8*byte_index+:8];
      end
      for (int unsigned w = 0; w < ROW_WORDS; w++) begin
        merge_poison[lane][w] = merge_write[lane].poison[w] ||
            (dec_r[lane].poison[w] && !(&merge_write[lane].wmask[w*WORD_BYTES+:WORD_BYTES]));
      end
    end
  end

  // Return read halves: half 0 from lane 0 in stage 3, half 1 from lane 1 in stage 4
  always_comb begin
    o_dres_valid = stage_read[3] || stage_read[4];
    if (stage_read[3]) begin
      o_dres.dst       = stage_r[3].dst;
      o_dres.port      = stage_r[3].port;
      o_dres.slot      = stage_r[3].slot;
      o_dres.dirty     = stage_r[3].dirty;
      o_dres.writeback = stage_r[3].writeback;
      o_dres.half      = 1'b0;
      o_dres.poison    = dec_r[0].poison;
      o_dres.corrected = dec_r[0].corrected;
      o_dres.data      = dec_r[0].data;
    end else begin
      o_dres.dst       = stage_r[4].dst;
      o_dres.port      = stage_r[4].port;
      o_dres.slot      = stage_r[4].slot;
      o_dres.dirty     = stage_r[4].dirty;
      o_dres.writeback = stage_r[4].writeback;
      o_dres.half      = 1'b1;
      o_dres.poison    = dec_r[1].poison;
      o_dres.corrected = dec_r[1].corrected;
      o_dres.data      = dec_r[1].data;
    end
  end

  // Summarize each corrected half: lane 0 in stage 3, lane 1 in stage 4, any read kind
  assign lane_valid[0] = stage_read[3] || stage_partial[3];
  assign lane_valid[1] = stage_read[4] || stage_partial[4];
  assign lane_cmd[0]   = stage_r[3];
  assign lane_cmd[1]   = stage_r[4];

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_ue_count[lane]  = '0;
      lane_corrected[lane] = '0;
      lane_syndrome[lane]  = '0;
      for (int w = ROW_WORDS - 1; w >= 0; w--) begin
        lane_ue_count[lane]  = lane_ue_count[lane] + row_count_t'(dec_r[lane].poison[w]);
        lane_corrected[lane] = lane_corrected[lane] + row_count_t'(dec_r[lane].corrected[w]);
        if (dec_r[lane].poison[w]) lane_syndrome[lane] = dec_r[lane].syndrome[w];
      end
      lane_ue[lane] = lane_valid[lane] && (dec_r[lane].poison != '0);
    end
  end

  // Build the reports. The slice field carries the number of uncorrectable words of the half
  // minus one, because the register file fills in the slice from the source it arrived on.
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_report[lane].kind = ERR_DATA_UE;
      lane_report[lane].slice = slice_t'(lane_ue_count[lane] - 1'b1);
      lane_report[lane].set = {lane_cmd[lane].row_base[ROW_BASE_W-1:WAY_W], lane_cmd[lane].bank};
      lane_report[lane].way = lane_cmd[lane].row_base[WAY_W-1:0];
      lane_report[lane].addr = lane_cmd[lane].addr;
      lane_report[lane].syndrome = lane_syndrome[lane];
    end
  end

  // Register the reports and the corrected words of the cycle. Both lanes report in the same
  // cycle when a partial write and a read are issued back to back; lane 1 holds the older
  // command and goes out on the first source.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_ue_r   <= '0;
      corrected_r <= '0;
    end else begin
      lane_ue_r <= {lane_ue[0], lane_ue[1]};
      corrected_r <= CORRECTED_W'(lane_valid[0] ? lane_corrected[0] : '0) +
          CORRECTED_W'(lane_valid[1] ? lane_corrected[1] : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    lane_report_r <= {lane_report[0], lane_report[1]};
  end

  assign o_err_valid = lane_ue_r;
  assign o_err       = lane_report_r;
  assign o_corrected = corrected_r;

  // Report every finished read of a requester, and its line when either half was poisoned
  assign read_done   = stage_read[4] && (stage_r[4].dst == DDST_RESP);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half0_ue_r     <= 1'b0;
      read_done_r    <= 1'b0;
      poison_valid_r <= 1'b0;
    end else begin
      half0_ue_r     <= lane_ue[0];
      read_done_r    <= read_done;
      poison_valid_r <= read_done && (half0_ue_r || lane_ue[1]);
    end
  end

  always_ff @(posedge i_clk) begin
    poison_r.set  <= lane_report[1].set;
    poison_r.way  <= lane_report[1].way;
    poison_r.addr <= lane_cmd[1].addr;
  end

  assign o_read_done    = read_done_r;
  assign o_poison_valid = poison_valid_r;
  assign o_poison       = poison_r;

`ifndef SYNTHESIS
  // Data reports carry at least one uncorrectable word
  for (genvar lane = 0; lane < LANES; lane++) begin : g_report
    a_report_has_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_err_valid[lane] |-> o_err[lane].kind == ERR_DATA_UE);
  end

  // A poisoned read is one of the finished reads
  a_poison_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_poison_valid |-> o_read_done);

  // One injection an arming, on exactly one row
  a_inject_one_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(inj_pick));

  a_inject_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inject |=> !inject);

  // The flips row 1 took at its bank are the ones the rule picks for it now
  a_row1_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) |-> $past(row1_flip_next) == inj_pick[SRC_ROW1] &&
      (!inj_pick[SRC_ROW1] || $past(inj_flip_nxt) == inj_row_flip[SRC_ROW1]));

  a_inject_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inject |-> $past(i_inj.arm));

  // Only defined operations
  a_known_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dop_valid |-> cmd_valid);

  // Reads at least two cycles apart
  a_read_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cmd_valid && (i_dop.kind == DOP_READ)) |=> !(cmd_valid && (i_dop.kind == DOP_READ)));

  // One read half a cycle
  a_one_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(stage_read[3] && stage_read[4]));

  // Half 0 exactly DATA_RD_LAT cycles after its read, half 1 right behind it
  a_read_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cmd_valid && (i_dop.kind == DOP_READ)) |-> ##DATA_RD_LAT
      (o_dres_valid && !o_dres.half) ##1 (o_dres_valid && o_dres.half));

  // No new command on a bank while it is busy
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_busy
    logic bank_cmd;
    assign bank_cmd = cmd_valid && (cmd.bank == bank_t'(b));

    a_bank_busy_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (bank_cmd && (i_dop.kind == DOP_READ)) |=> !bank_cmd [* DATA_RD_BUSY - 1]);

    a_bank_busy_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (bank_cmd && (i_dop.kind == DOP_WRITE)) |=> !bank_cmd [* DATA_WR_BUSY - 1]);

    a_bank_busy_rmw :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (bank_cmd && (i_dop.kind == DOP_WRITE_PARTIAL)) |=> !bank_cmd [* DATA_RMW_BUSY - 1]);
  end
`endif

endmodule
