// Simulation model of fakeram7_128x64

module fakeram7_128x64 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 6:0] addr_in,
  input  logic [63:0] wd_in,
  output logic [63:0] rd_out
);

  localparam int unsigned DEPTH = 128;
  localparam int unsigned WIDTH = 64;

  logic [WIDTH-1:0] mem_r[DEPTH];

  // Write or read one word; the output holds between reads
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_r[addr_in] <= wd_in;
      end else begin
        rd_out <= mem_r[addr_in];
      end
    end
  end

endmodule
