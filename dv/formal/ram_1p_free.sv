// Single-port RAM model for proofs

// It stands in for the RAM wrapper of the same name where no property depends on the words
// stored, and returns a free word on every read.
module pt_ram_1p #(
  parameter int unsigned DEPTH = 512,
  parameter int unsigned WIDTH = 64
) (
  input  logic                     i_clk,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                     i_en,
  input  logic                     i_we,
  input  logic [$clog2(DEPTH)-1:0] i_addr,
  input  logic [        WIDTH-1:0] i_wdata,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [        WIDTH-1:0] o_rdata
);

  // Left undriven, so the prover sets it freely in every cycle
  logic [WIDTH-1:0] free_word;

  always_ff @(posedge i_clk) begin
    o_rdata <= free_word;
  end

endmodule
