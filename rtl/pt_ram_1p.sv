// Single-port RAM wrapper

module pt_ram_1p #(
  parameter int unsigned DEPTH = 512,
  parameter int unsigned WIDTH = 64
) (
  input  logic                     i_clk,
  input  logic                     i_en,
  input  logic                     i_we,
  input  logic [$clog2(DEPTH)-1:0] i_addr,
  input  logic [        WIDTH-1:0] i_wdata,
  output logic [        WIDTH-1:0] o_rdata
);

  // Read data is valid in the cycle after a read. It holds until the next access here, but
  // callers must not rely on that, because a macro may change it on a write.

`ifdef SYNTHESIS
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_MAX_BITS = 4096;

  // Macro table: depth, width and placed footprint (nm, with the 2 um halo)
  localparam int unsigned NUM_MACROS = 4;
  localparam int unsigned MACRO_2048X39 = 0;
  localparam int unsigned MACRO_256X32 = 1;
  localparam int unsigned MACRO_128X64 = 2;
  localparam int unsigned MACRO_64X256 = 3;
  localparam int unsigned MACRO_DEPTHS[NUM_MACROS] = '{2048, 256, 128, 64};
  localparam int unsigned MACRO_WIDTHS[NUM_MACROS] = '{39, 32, 64, 256};
  localparam longint unsigned MACRO_X_NM[NUM_MACROS] = '{24330, 12360, 20720, 37250};
  localparam longint unsigned MACRO_Y_NM[NUM_MACROS] = '{170600, 46000, 25600, 50800};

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

    // Write or read one word
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          o_rdata <= mem_r[i_addr];
        end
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

    logic [  EXT_ADDR_W-1:0]             ext_addr;
    logic [MACRO_ADDR_W-1:0]             macro_addr;
    logic [   ROW_SEL_W-1:0]             row_sel;
    logic [        ROWS-1:0]             row_en;
    logic [      TILE_W-1:0]             tile_wdata;
    logic [        ROWS-1:0][TILE_W-1:0] tile_rdata;

    // Split the address into macro row and word
    assign ext_addr   = EXT_ADDR_W'(i_addr);
    assign macro_addr = ext_addr[MACRO_ADDR_W-1:0];
    assign row_sel    = ROW_SEL_W'(ext_addr >> MACRO_ADDR_W);

    always_comb begin
      for (int unsigned r = 0; r < ROWS; r++) begin
        row_en[r] = i_en && (row_sel == ROW_SEL_W'(r));
      end
      tile_wdata            = '0;
      tile_wdata[WIDTH-1:0] = i_wdata;
    end

    // Select the row read. The single-port wrapper loads the select on every access, a write
    // included, so that the late write enable stays off these flops.
    pt_ram_row_sel #(
      .ROWS     (ROWS),
      .WIDTH    (WIDTH),
      .TILE_W   (TILE_W),
      .ROW_SEL_W(ROW_SEL_W)
    ) u_row_sel (
      .i_clk       (i_clk),
      .i_en        (i_en),
      .i_row_sel   (row_sel),
      .i_tile_rdata(tile_rdata),
      .o_rdata     (o_rdata)
    );

    // Tile the macros by depth and width. The macros have no write mask, so the wrapper
    // always writes whole words.
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO == MACRO_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en[r]),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == MACRO_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en[r]),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == MACRO_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en[r]),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO == MACRO_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en[r]),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (tile_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
`endif
  end

`ifndef SYNTHESIS
  // Address in range
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH));
`endif

endmodule
