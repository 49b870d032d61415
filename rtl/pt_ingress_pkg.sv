// Ingress package

package pt_ingress_pkg;

  import pt_pkg::*;

  // Burst geometry
  localparam int unsigned PAGE_W = 12;
  localparam int unsigned LANE_W = $clog2(S_STRB_W);
  localparam int unsigned SIZE_W = 3;
  localparam int unsigned BURST_W = 2;
  localparam int unsigned LINES_W = ROB_W + 1;
  localparam int unsigned WRAP_W = 8;
  localparam int unsigned LINE_SEL_W = PAGE_W - OFFSET_W;
  localparam int unsigned WRAP_LINE_W = WRAP_W - OFFSET_W;
  localparam int unsigned QUARTER_W = OFFSET_W - LANE_W;
  localparam int unsigned MAX_SIZE = LANE_W;
  localparam int unsigned MAX_FIXED_LEN = 15;

  typedef logic [PAGE_W-1:0] page_off_t;
  typedef logic [LINES_W-1:0] burst_lines_t;
  typedef logic [WRAP_W-1:0] wrap_mask_t;
  typedef logic [S_STRB_W-1:0] lanes_t;
  typedef logic [ROB_W:0] rob_ptr_t;
  typedef logic [WTRK_W-1:0] wtrk_idx_t;

  // Read bursts held by the reorder buffer
  localparam int unsigned BURST_IDX_W = $clog2(MAX_RD_OUT);
  typedef logic [BURST_IDX_W-1:0] burst_idx_t;
  typedef logic [BURST_IDX_W:0] burst_ptr_t;

  // Window granules: CAR windows are multiples of 32 KiB, stash buffers of 2 KiB
  localparam int unsigned CAR_GRAIN_W = 15;
  localparam int unsigned CAR_G_W = ADDR_W - CAR_GRAIN_W;
  localparam int unsigned STASH_GRAIN_W = 11;
  localparam int unsigned STASH_G_W = ADDR_W - STASH_GRAIN_W;
  localparam int unsigned BUF_LINE_W = 8;

  // Live CAR window, in granules; limit is one past its end
  typedef struct packed {
    logic               live;
    logic [CAR_G_W-1:0] base;
    logic [CAR_G_W:0]   limit;
  } car_bounds_t;

  // Stash ring window of one radio port, in granules, and its buffer layout
  typedef struct packed {
    logic                 enable;
    logic [STASH_G_W-1:0] base;
    logic [STASH_G_W:0]   limit;
  } stash_bounds_t;

  typedef struct packed {
    logic [1:0] buf_size;
    logic [3:0] hdr_lines;
    part_t      part;
  } stash_layout_t;

  // Register stages from the configuration to the window bounds
  localparam int unsigned WINDOW_STAGES = 2;

  // Window class of a burst, from the window registers of its handshake cycle
  typedef struct packed {
    logic          car;
    logic          stash_low;
    logic          stash_high;
    stash_layout_t layout;
  } burst_class_t;

  // Accepted AR or AW burst
  typedef struct packed {
    logic [S_ID_W-1:0]    id;
    logic [ADDR_W-1:0]    addr;
    logic [AXI_LEN_W-1:0] len;
    logic [SIZE_W-1:0]    size;
    logic [BURST_W-1:0]   burst;
    part_t                part;
    logic                 hint;
    logic                 not_ready;
    burst_lines_t         lines;
  } burst_t;

  // Read burst waiting for its R beats
  typedef struct packed {
    logic [S_ID_W-1:0]    id;
    page_off_t            addr;
    logic [AXI_LEN_W-1:0] len;
    logic [SIZE_W-1:0]    size;
    logic [BURST_W-1:0]   burst;
    logic                 err;
    rob_ptr_t             slot;
    rob_ptr_t             second;
    logic                 crosses;
  } rob_burst_t;

  // Bytes of one transfer, minus one
  function automatic logic [LANE_W-1:0] size_mask(input logic [SIZE_W-1:0] size);
    logic [LANE_W-1:0] mask;
    for (int unsigned b = 0; b < LANE_W; b++) begin
      mask[b] = size > SIZE_W'(b);
    end
    return mask;
  endfunction

  // Bytes of one burst, minus one
  function automatic page_off_t burst_bytes_m1(input logic [AXI_LEN_W-1:0] len,
                                               input logic [SIZE_W-1:0] size);
    return (PAGE_W'(len) << size) | PAGE_W'(size_mask(size));
  endfunction

  // Byte mask of a wrap window
  function automatic wrap_mask_t wrap_mask(input logic [AXI_LEN_W-1:0] len,
                                           input logic [SIZE_W-1:0] size);
    return WRAP_W'(burst_bytes_m1(len, size));
  endfunction

  // Lines of a wrap window, minus one
  function automatic logic [WRAP_LINE_W-1:0] wrap_lines_m1(input logic [AXI_LEN_W-1:0] len,
                                                           input logic [SIZE_W-1:0] size);
    return WRAP_LINE_W'(burst_bytes_m1(len, size) >> OFFSET_W);
  endfunction

  // Count the lines a read burst touches, one request each
  function automatic burst_lines_t rd_lines(
      input logic [OFFSET_W-1:0] addr, input logic [AXI_LEN_W-1:0] len,
      input logic [SIZE_W-1:0] size, input logic [BURST_W-1:0] burst);
    logic         [OFFSET_W-1:0] aligned;
    burst_lines_t                lines;
    aligned = addr & ~OFFSET_W'(size_mask(size));
    unique case (burst)
      AXI_BURST_FIXED: lines = LINES_W'(1);
      AXI_BURST_WRAP:  lines = LINES_W'(wrap_lines_m1(len, size)) + LINES_W'(1);
      default: begin
        lines = LINES_W'(((PAGE_W + 1)'(aligned) + (PAGE_W + 1)'(burst_bytes_m1(len, size))) >>
                         OFFSET_W) + LINES_W'(1);
      end
    endcase
    return lines;
  endfunction

  // Count the line requests of a write burst. A FIXED beat is a request of its own, and a
  // wrap that starts inside a line comes back to that line at its end.
  function automatic burst_lines_t wr_lines(
      input logic [OFFSET_W-1:0] addr, input logic [AXI_LEN_W-1:0] len,
      input logic [SIZE_W-1:0] size, input logic [BURST_W-1:0] burst);
    burst_lines_t lines;
    lines = rd_lines(addr, len, size, burst);
    unique case (burst)
      AXI_BURST_FIXED: lines = LINES_W'(len) + LINES_W'(1);
      AXI_BURST_WRAP: begin
        if (wrap_lines_m1(len, size) != '0 && addr != '0) begin
          lines = lines + LINES_W'(1);
        end
      end
      default:         ;
    endcase
    return lines;
  endfunction

  // An INCR burst stays inside its 4 KiB page
  function automatic logic incr_in_page(input page_off_t addr, input logic [AXI_LEN_W-1:0] len,
                                        input logic [SIZE_W-1:0] size);
    logic [PAGE_W:0] aligned;
    logic [PAGE_W:0] span;
    aligned = {1'b0, addr & ~PAGE_W'(size_mask(size))};
    span    = {1'b0, burst_bytes_m1(len, size)};
    return aligned + span < (PAGE_W + 1)'(1 << PAGE_W);
  endfunction

  // Address of the next beat, within the 4 KiB page
  function automatic page_off_t beat_next(input page_off_t addr, input logic [SIZE_W-1:0] size,
                                          input logic [BURST_W-1:0] burst,
                                          input wrap_mask_t window);
    page_off_t aligned;
    page_off_t stepped;
    page_off_t next;
    aligned = addr & ~PAGE_W'(size_mask(size));
    stepped = aligned + (PAGE_W'(1) << size);
    unique case (burst)
      AXI_BURST_FIXED: next = addr;
      AXI_BURST_WRAP:  next = (addr & ~PAGE_W'(window)) | (stepped & PAGE_W'(window));
      default:         next = stepped;
    endcase
    return next;
  endfunction

  // The next beat lies in another line
  function automatic logic beat_cross(
      input logic [OFFSET_W-1:0] addr, input logic [SIZE_W-1:0] size,
      input logic [BURST_W-1:0] burst, input logic [WRAP_LINE_W-1:0] window_lines);
    logic at_line_end;
    logic crosses;
    at_line_end = &(addr | OFFSET_W'(size_mask(size)));
    unique case (burst)
      AXI_BURST_FIXED: crosses = 1'b0;
      AXI_BURST_WRAP:  crosses = at_line_end && window_lines != '0;
      default:         crosses = at_line_end;
    endcase
    return crosses;
  endfunction

  // Byte lanes of a narrow or unaligned beat
  function automatic lanes_t beat_lanes(input logic [LANE_W-1:0] addr,
                                        input logic [SIZE_W-1:0] size);
    logic   [LANE_W-1:0] mask;
    lanes_t              lanes;
    mask = size_mask(size);
    for (int unsigned b = 0; b < S_STRB_W; b++) begin
      lanes[b] = ((LANE_W'(b) & ~mask) == (addr & ~mask)) && (LANE_W'(b) >= addr);
    end
    return lanes;
  endfunction

  // Slot of the beat after the one at addr, which sits in slot. A wrap counts its lines from
  // the first slot, because it can come back to the line it started in.
  function automatic rob_ptr_t slot_after(
      input rob_ptr_t first, input rob_ptr_t slot, input logic [WRAP_LINE_W-1:0] start_line,
      input page_off_t addr, input logic [SIZE_W-1:0] size, input logic [BURST_W-1:0] burst,
      input wrap_mask_t window);
    // Only the line bits of the next address are read
    // verilator lint_off UNUSEDSIGNAL
    page_off_t                   next;
    // verilator lint_on UNUSEDSIGNAL
    logic      [WRAP_LINE_W-1:0] index;
    rob_ptr_t                    after;
    next  = beat_next(addr, size, burst, window);
    index = (next[WRAP_W-1:OFFSET_W] - start_line) & window[WRAP_W-1:OFFSET_W];
    if (burst == AXI_BURST_WRAP) begin
      after = first + (ROB_W + 1)'(index);
    end else begin
      after = slot +
          (ROB_W + 1)'(beat_cross(addr[OFFSET_W-1:0], size, burst, window[WRAP_W-1:OFFSET_W]));
    end
    return after;
  endfunction

  // The burst's page lies inside the live CAR window. A burst never crosses a window edge,
  // because the window is a multiple of 32 KiB at a 32 KiB boundary.
  function automatic logic car_inside(input car_bounds_t win, input logic [CAR_G_W-1:0] grain);
    return win.live && grain >= win.base && {1'b0, grain} < win.limit;
  endfunction

  // A 2 KiB granule lies inside an enabled stash window
  function automatic logic stash_inside(input stash_bounds_t win,
                                        input logic [STASH_G_W-1:0] grain);
    return win.enable && grain >= win.base && {1'b0, grain} < win.limit;
  endfunction

  // A line is a header line when its index in its buffer is below the header length. The base
  // is aligned to the buffer size, so the index is read from the line address alone.
  function automatic logic stash_header(input logic [1:0] buf_size, input logic [3:0] hdr_lines,
                                        input logic [BUF_LINE_W-1:0] line);
    logic [BUF_LINE_W-1:0] keep;
    keep = BUF_LINE_W'((9'h1 << (5 + buf_size)) - 9'h1);
    return (line & keep) < BUF_LINE_W'(hdr_lines);
  endfunction

  // Step to the next line of a split burst, inside the page (INCR) or the window (WRAP)
  function automatic line_addr_t line_next(input line_addr_t addr, input logic [BURST_W-1:0] burst,
                                           input logic [WRAP_LINE_W-1:0] window_lines);
    logic [LINE_SEL_W-1:0] keep;
    logic [LINE_SEL_W-1:0] low;
    keep = (burst == AXI_BURST_WRAP) ? LINE_SEL_W'(window_lines) : '1;
    low  = addr[LINE_SEL_W-1:0];
    low  = (low & ~keep) | ((low + 1'b1) & keep);
    return {addr[LINE_ADDR_W-1:LINE_SEL_W], low};
  endfunction

endpackage
