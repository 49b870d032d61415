// RAM macro row select

module pt_ram_row_sel #(
  parameter int unsigned ROWS      = 2,
  parameter int unsigned WIDTH     = 64,
  parameter int unsigned TILE_W    = 64,
  parameter int unsigned ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
  input  logic                             i_clk,
  input  logic                             i_en,
  input  logic [ROW_SEL_W-1:0]             i_row_sel,
  // Padding columns of the last macro are never read
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [     ROWS-1:0][TILE_W-1:0] i_tile_rdata,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [    WIDTH-1:0]             o_rdata
);

  localparam int unsigned SEL_GROUP_W = 8;
  localparam int unsigned SEL_COPIES = (WIDTH + SEL_GROUP_W - 1) / SEL_GROUP_W;

  if (ROWS == 1) begin : g_one_row
    assign o_rdata = i_tile_rdata[0][WIDTH-1:0];
  end else begin : g_rows
    (* keep *) logic [SEL_COPIES-1:0][ROWS-1:0] row_hot_r;

    // Keep the row read one-hot, with one copy for every 8 output bits, so that no select
    // flop drives the whole output mux. A single binary select set the read path of the tag
    // RAMs. The copies carry keep, because synthesis joins equal registers.
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        for (int unsigned c = 0; c < SEL_COPIES; c++) begin
          for (int unsigned r = 0; r < ROWS; r++) begin
            row_hot_r[c][r] <= i_row_sel == ROW_SEL_W'(r);
          end
        end
      end
    end

    // Select the row read
    always_comb begin
      o_rdata = '0;
      for (int unsigned b = 0; b < WIDTH; b++) begin
        for (int unsigned r = 0; r < ROWS; r++) begin
          o_rdata[b] = o_rdata[b] | (row_hot_r[b/SEL_GROUP_W][r] & i_tile_rdata[r][b]);
        end
      end
    end
  end

endmodule
