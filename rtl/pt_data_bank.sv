// Data bank

module pt_data_bank
  import pt_pkg::*;
  import pt_data_pkg::*;
#(
  parameter bank_t BANK = '0
) (
  input  logic                          i_clk,
  // Reset only qualifies the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                          i_rst_n,
  /* verilator lint_on UNUSEDSIGNAL */
  input  bank_access_t [NUM_ACCESS-1:0] i_access,
  output row_t                          o_rdata
);

  logic      [NUM_ACCESS-1:0] select;
  logic                       ram_en;
  logic                       ram_we;
  row_addr_t                  ram_addr;
  row_t                       ram_wdata;

  // Take the one access aimed at this bank
  always_comb begin
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    for (int unsigned s = 0; s < NUM_ACCESS; s++) begin
      select[s] = i_access[s].valid && (i_access[s].bank == BANK);
      if (select[s]) begin
        ram_we    = ram_we | i_access[s].write;
        ram_addr  = ram_addr | i_access[s].row;
        ram_wdata = ram_wdata | i_access[s].wdata;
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
`endif

endmodule
