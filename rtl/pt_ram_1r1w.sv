// Two-port RAM wrapper, one read and one write port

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

  // Read data is valid in the cycle after i_re and holds until the next read. A read of the
  // address written in the same cycle returns the old word, so callers that need the new
  // one must forward it themselves.

`ifdef SYNTHESIS
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // Macro table: depth, width and placed footprint (nm, with the 2 um halo)
  localparam int unsigned NUM_MACROS = 3;
  localparam int unsigned MACRO_128X64 = 0;
  localparam int unsigned MACRO_64X64 = 1;
  localparam int unsigned MACRO_32X46 = 2;
  localparam int unsigned MACRO_DEPTHS[NUM_MACROS] = '{128, 64, 32};
  localparam int unsigned MACRO_WIDTHS[NUM_MACROS] = '{64, 64, 46};
  localparam longint unsigned MACRO_X_NM[NUM_MACROS] = '{12360, 12360, 10080};
  localparam longint unsigned MACRO_Y_NM[NUM_MACROS] = '{37600, 32000, 20800};

  // Pick the macro whose tiling covers the array in the least area
  function automatic int unsigned pick_macro();
    longint unsigned best_cost;
    longint unsigned cost;
    int unsigned     tiles;
    int unsigned     best;
    best      = 0;
    best_cost = '1;
    for (int unsigned m = 0; m < NUM_MACROS; m++) begin
      tiles = ((DEPTH + MACRO_DEPTHS[m] - 1) / MACRO_DEPTHS[m]) *
          ((WIDTH + MACRO_WIDTHS[m] - 1) / MACRO_WIDTHS[m]);
      cost = 64'(tiles) * MACRO_X_NM[m] * MACRO_Y_NM[m];
      if (cost < best_cost) begin
        best      = m;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam bit USE_MACROS = (DEPTH * WIDTH > FLOP_MAX_BITS);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    // Write one word
    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    // Read one word, old data on a collision
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        o_rdata <= mem_r[i_raddr];
      end
    end

  end else begin : g_macros
`ifdef SYNTHESIS
    localparam int unsigned MACRO = pick_macro();
    localparam int unsigned MACRO_DEPTH = MACRO_DEPTHS[MACRO];
    localparam int unsigned MACRO_WIDTH = MACRO_WIDTHS[MACRO];
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned EXT_ADDR_W = ADDR_W + MACRO_ADDR_W;
    localparam int unsigned TILE_W = COLS * MACRO_WIDTH;

    logic [  EXT_ADDR_W-1:0]             ext_raddr;
    logic [  EXT_ADDR_W-1:0]             ext_waddr;
    logic [MACRO_ADDR_W-1:0]             macro_raddr;
    logic [MACRO_ADDR_W-1:0]             macro_waddr;
    logic [   ROW_SEL_W-1:0]             rrow_sel;
    logic [   ROW_SEL_W-1:0]             wrow_sel;
    logic [        ROWS-1:0]             row_re;
    logic [        ROWS-1:0]             row_we;
    logic [      TILE_W-1:0]             tile_wdata;
    logic [        ROWS-1:0][TILE_W-1:0] tile_rdata;

    // Split the addresses into macro row and word
    assign ext_raddr   = EXT_ADDR_W'(i_raddr);
    assign ext_waddr   = EXT_ADDR_W'(i_waddr);
    assign macro_raddr = ext_raddr[MACRO_ADDR_W-1:0];
    assign macro_waddr = ext_waddr[MACRO_ADDR_W-1:0];
    assign rrow_sel    = ROW_SEL_W'(ext_raddr >> MACRO_ADDR_W);
    assign wrow_sel    = ROW_SEL_W'(ext_waddr >> MACRO_ADDR_W);

    always_comb begin
      for (int unsigned r = 0; r < ROWS; r++) begin
        row_re[r] = i_re && (rrow_sel == ROW_SEL_W'(r));
        row_we[r] = i_we && (wrow_sel == ROW_SEL_W'(r));
      end
      tile_wdata            = '0;
      tile_wdata[WIDTH-1:0] = i_wdata;
    end

    // Select the row read
    pt_ram_row_sel #(
      .ROWS     (ROWS),
      .WIDTH    (WIDTH),
      .TILE_W   (TILE_W),
      .ROW_SEL_W(ROW_SEL_W)
    ) u_row_sel (
      .i_clk       (i_clk),
      .i_en        (i_re),
      .i_row_sel   (rrow_sel),
      .i_tile_rdata(tile_rdata),
      .o_rdata     (o_rdata)
    );

    // Tile the macros by depth and width. The bit write mask is held high, so the wrapper
    // always writes whole words.
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO == MACRO_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (row_re[r]),
            .raddr_in (macro_raddr),
            .rdata_out(tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (row_we[r]),
            .waddr_in (macro_waddr),
            .wdata_in (tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else if (MACRO == MACRO_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (row_re[r]),
            .raddr_in (macro_raddr),
            .rdata_out(tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (row_we[r]),
            .waddr_in (macro_waddr),
            .wdata_in (tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else if (MACRO == MACRO_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (row_re[r]),
            .raddr_in (macro_raddr),
            .rdata_out(tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (row_we[r]),
            .waddr_in (macro_waddr),
            .wdata_in (tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end
`endif
  end

`ifndef SYNTHESIS
  // Addresses in range
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (32'(i_raddr) < DEPTH));
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (32'(i_waddr) < DEPTH));
`endif

endmodule
