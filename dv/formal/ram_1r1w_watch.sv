// Two-port RAM model for proofs

// It stands in for the RAM wrapper of the same name and keeps only the word at one address,
// chosen freely at the start and held. A read of any other address returns a free
// value, so a property proved about the watched address holds for every address.
module pt_ram_1r1w #(
  parameter int unsigned DEPTH = 512,
  parameter int unsigned WIDTH = 64
) (
  input  logic                     i_clk,
  input  logic                     i_re,
  input  logic [$clog2(DEPTH)-1:0] i_raddr,
  output logic [        WIDTH-1:0] o_rdata,
  input  logic                     i_we,
  input  logic [$clog2(DEPTH)-1:0] i_waddr,
  input  logic [        WIDTH-1:0] i_wdata
);

  logic [$clog2(DEPTH)-1:0] watch_addr;
  logic [        WIDTH-1:0] watch_word;
  // Left undriven, so the prover sets it freely in every cycle
  logic [        WIDTH-1:0] other_word;

  // Hold the watched address from its free initial value
  always_ff @(posedge i_clk) begin
    watch_addr <= watch_addr;
  end

  // Write the watched word
  always_ff @(posedge i_clk) begin
    if (i_we && i_waddr == watch_addr) begin
      watch_word <= i_wdata;
    end
  end

  // Read, old data on a collision
  always_ff @(posedge i_clk) begin
    if (i_re) begin
      o_rdata <= (i_raddr == watch_addr) ? watch_word : other_word;
    end
  end

endmodule
