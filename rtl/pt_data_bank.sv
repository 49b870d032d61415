// Data bank

module pt_data_bank
  import pt_pkg::*;
  import pt_data_pkg::*;
#(
  parameter bank_t BANK = '0
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  // Accesses of this cycle. Row 1 of a command and the merged rows of a partial write are
  // also announced a cycle ahead, and the bank takes them from its own registers.
  input  bank_access_t [NUM_ACCESS-1:0] i_access,
  input  bank_access_t [NUM_ACCESS-1:0] i_access_next,
  output row_t                          o_rdata
);

  logic         [NUM_ACCESS-1:0] select;
  logic         [NUM_ACCESS-1:0] early_sel_r;
  logic                          row1_write_r;
  row_addr_t                     row1_addr_r;
  row_t                          row1_data_r;
  logic                          ram_en;
  logic                          ram_we;
  row_addr_t                     ram_addr;
  row_t                          ram_wdata;

  // Register the announced accesses at the bank, so the write data, address and selects of
  // row 1 and the selects of the merged rows reach the macro from flops beside it, without
  // the wire from the array's command stages in the cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      early_sel_r <= '0;
    end else begin
      early_sel_r[SRC_ROW0]   <= 1'b0;
      early_sel_r[SRC_ROW1]   <= i_access_next[SRC_ROW1].valid &&
          (i_access_next[SRC_ROW1].bank == BANK);
      early_sel_r[SRC_MERGE0] <= i_access_next[SRC_MERGE0].valid &&
          (i_access_next[SRC_MERGE0].bank == BANK);
      early_sel_r[SRC_MERGE1] <= i_access_next[SRC_MERGE1].valid &&
          (i_access_next[SRC_MERGE1].bank == BANK);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_access_next[SRC_ROW1].valid && (i_access_next[SRC_ROW1].bank == BANK)) begin
      row1_write_r <= i_access_next[SRC_ROW1].write;
      row1_addr_r  <= i_access_next[SRC_ROW1].row;
      row1_data_r  <= i_access_next[SRC_ROW1].wdata;
    end
  end

  // Take the one access aimed at this bank
  always_comb begin
    select             = early_sel_r;
    select[SRC_ROW0]   = i_access[SRC_ROW0].valid && (i_access[SRC_ROW0].bank == BANK);
    ram_we             = 1'b0;
    ram_addr           = '0;
    ram_wdata          = '0;
    for (int unsigned s = 0; s < NUM_ACCESS; s++) begin
      if (select[s]) begin
        if (s == SRC_ROW1) begin
          ram_we    = ram_we | row1_write_r;
          ram_addr  = ram_addr | row1_addr_r;
          ram_wdata = ram_wdata | row1_data_r;
        end else begin
          ram_we    = ram_we | i_access[s].write;
          ram_addr  = ram_addr | i_access[s].row;
          ram_wdata = ram_wdata | i_access[s].wdata;
        end
      end
    end
    ram_en = |select;
  end

  pt_ram_1p #(
    .DEPTH(BANK_WORDS),
    .WIDTH(BANK_ROW_W)
  ) u_ram (
    .i_clk  (i_clk),
    .i_en   (ram_en),
    .i_we   (ram_we),
    .i_addr (ram_addr),
    .i_wdata(ram_wdata),
    .o_rdata(o_rdata)
  );

`ifndef SYNTHESIS
  // One access a cycle
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(select));

  // The registered selects and row 1 are the accesses of this cycle
  for (genvar s = 1; s < NUM_ACCESS; s++) begin : g_early
    a_early_select :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        early_sel_r[s] == (i_access[s].valid && (i_access[s].bank == BANK)));
  end

  a_row1_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      early_sel_r[SRC_ROW1] |-> row1_write_r == i_access[SRC_ROW1].write &&
      row1_addr_r == i_access[SRC_ROW1].row);
`endif

endmodule
