// Ingress read splitter

module pt_ingress_rd
  import pt_pkg::*;
  import pt_ingress_pkg::*;
#(
  parameter int unsigned PORT_ID = 0
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic        [1:0] i_slices_log2,
  input logic              i_mem_ready,
  input logic              i_accept_en,
  input car_bounds_t       i_car,
  input logic              i_car_steady,
  input logic              i_car_live,

  // AR channel
  input  logic                  i_arvalid,
  output logic                  o_arready,
  input  logic [    S_ID_W-1:0] i_arid,
  input  logic [    ADDR_W-1:0] i_araddr,
  input  logic [ AXI_LEN_W-1:0] i_arlen,
  input  logic [           2:0] i_arsize,
  input  logic [           1:0] i_arburst,
  input  logic [S_ARUSER_W-1:0] i_aruser,

  // Reorder buffer allocation
  input  logic         [ROB_W:0] i_free_slots,
  input  rob_ptr_t               i_alloc_ptr,
  input  burst_idx_t             i_alloc_burst,
  input  logic                   i_desc_full,
  output logic                   o_alloc_valid,
  output burst_lines_t           o_alloc_lines,
  output rob_burst_t             o_alloc_desc,

  // Burst of each line sent
  output burst_idx_t o_own_burst,

  // Line requests
  output logic      o_req_valid,
  input  logic      i_req_take,
  output line_req_t o_req,
  output slice_t    o_req_slice,

  output logic o_idle
);

  localparam int unsigned AR_DEPTH = 2;

  burst_t                         ar_in;
  // Reads carry no stash hint
  // verilator lint_off UNUSEDSIGNAL
  burst_t                         head;
  // verilator lint_on UNUSEDSIGNAL
  logic                           head_valid;
  logic                           ar_full;
  logic                           ar_push;
  logic                           ar_pop;
  logic                           head_start;
  logic                           head_fits;
  logic                           slots_free;
  logic                           head_checked;
  logic                           head_err;
  burst_lines_t                   head_lines;

  // Window class of each burst accepted while memory is not ready
  logic                           check_push;
  logic                           check_pop;
  logic                           check_valid;
  // Reads take only the CAR result
  // verilator lint_off UNUSEDSIGNAL
  burst_class_t                   check_class;
  // verilator lint_on UNUSEDSIGNAL

  logic                           split_active_r;
  line_addr_t                     split_addr_r;
  burst_lines_t                   split_left_r;
  logic         [      ROB_W-1:0] split_slot_r;
  burst_idx_t                     split_burst_r;
  part_t                          split_part_r;
  logic                           split_not_ready_r;
  logic         [            1:0] split_burst_type_r;
  logic         [WRAP_LINE_W-1:0] split_wrap_r;

  line_addr_t                     req_addr;
  line_addr_t                     head_line;
  logic         [WRAP_LINE_W-1:0] head_wrap;

  // Accept AR and sample memory-ready per burst
  assign o_arready = i_accept_en && !ar_full;
  assign ar_push   = i_arvalid && o_arready;

  always_comb begin
    ar_in           = '0;
    ar_in.id        = i_arid;
    ar_in.addr      = i_araddr;
    ar_in.len       = i_arlen;
    ar_in.size      = i_arsize;
    ar_in.burst     = i_arburst;
    ar_in.part      = part_t'(i_aruser);
    ar_in.not_ready = !i_mem_ready;
    ar_in.lines     = rd_lines(i_araddr[OFFSET_W-1:0], i_arlen, i_arsize, i_arburst);
  end

  pt_fifo #(
    .WIDTH($bits(burst_t)),
    .DEPTH(AR_DEPTH)
  ) u_ar_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (ar_push),
    .i_data (ar_in),
    .i_pop  (ar_pop),
    .o_data (head),
    .o_valid(head_valid),
    .o_full (ar_full)
  );

  // Compare a burst accepted while memory is not ready with the CAR window of its handshake
  // cycle. It starts only once its class is offered, which is the cycle after its handshake
  // unless the window has just changed.
  assign check_push = ar_push && ar_in.not_ready;
  assign check_pop  = ar_pop && head.not_ready;

  pt_ingress_class #(
    .STASH(1'b0),
    .DEPTH(AR_DEPTH)
  ) u_class (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_car         (i_car),
    .i_car_steady  (i_car_steady),
    .i_car_live    (i_car_live),
    .i_stash       ('0),
    .i_layout      ('0),
    .i_stash_steady(1'b1),
    .i_push        (check_push),
    .i_page        (i_araddr[ADDR_W-1:PAGE_W]),
    .i_pop         (check_pop),
    .o_valid       (check_valid),
    .o_class       (check_class)
  );

  assign head_checked = !head.not_ready || check_valid;
  assign head_err = head.not_ready && !check_class.car;
  assign head_lines = head_err ? '0 : head.lines;

  // Start a burst when its slots are free. A refused burst takes none, so its class bypasses
  // the slot compare.
  assign slots_free = i_free_slots >= head.lines;
  assign head_fits = head_err || slots_free;
  assign head_start = !split_active_r && head_valid && head_checked && head_fits && !i_desc_full;
  assign ar_pop = head_start && (head_err || i_req_take);

  assign head_line = head.addr[ADDR_W-1:OFFSET_W];
  assign head_wrap = wrap_lines_m1(head.len, head.size);

  // Allocate slots and queue the burst for R
  assign o_alloc_valid = ar_pop;
  assign o_alloc_lines = head_lines;
  assign o_alloc_desc.id = head.id;
  assign o_alloc_desc.addr = head.addr[PAGE_W-1:0];
  assign o_alloc_desc.len = head.len;
  assign o_alloc_desc.size = head.size;
  assign o_alloc_desc.burst = head.burst;
  assign o_alloc_desc.err = head_err;
  assign o_alloc_desc.slot = i_alloc_ptr;
  assign o_alloc_desc.second = slot_after(
      i_alloc_ptr,
      i_alloc_ptr,
      head.addr[WRAP_W-1:OFFSET_W],
      head.addr[PAGE_W-1:0],
      head.size,
      head.burst,
      wrap_mask(
          head.len, head.size)
  );
  assign o_alloc_desc.crosses = beat_cross(
      head.addr[OFFSET_W-1:0], head.size, head.burst, head_wrap
  );

  // Present the current line
  assign req_addr = split_active_r ? split_addr_r : head_line;
  assign o_req_valid = split_active_r || (head_start && !head_err);
  assign o_own_burst = split_active_r ? split_burst_r : i_alloc_burst;

  always_comb begin
    o_req           = '0;
    o_req.kind      = REQ_READ;
    o_req.addr      = req_addr;
    o_req.part      = split_active_r ? split_part_r : head.part;
    o_req.port      = port_t'(PORT_ID);
    o_req.tag       = split_active_r ? split_slot_r : i_alloc_ptr[ROB_W-1:0];
    o_req.not_ready = split_active_r ? split_not_ready_r : head.not_ready;
    o_req.wmask     = '0;
    o_req.wdata     = '0;
  end

  assign o_req_slice = slice_hash(req_addr, i_slices_log2);

  // Walk the remaining lines of a burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_active_r <= 1'b0;
    end else if (i_req_take) begin
      if (split_active_r) begin
        split_active_r <= split_left_r != LINES_W'(1);
      end else begin
        split_active_r <= head.lines != LINES_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req_take) begin
      if (split_active_r) begin
        split_addr_r <= line_next(split_addr_r, split_burst_type_r, split_wrap_r);
        split_left_r <= split_left_r - 1'b1;
        split_slot_r <= split_slot_r + 1'b1;
      end else begin
        split_addr_r       <= line_next(head_line, head.burst, head_wrap);
        split_left_r       <= head.lines - 1'b1;
        split_slot_r       <= i_alloc_ptr[ROB_W-1:0] + 1'b1;
        split_burst_r      <= i_alloc_burst;
        split_part_r       <= head.part;
        split_not_ready_r  <= head.not_ready;
        split_burst_type_r <= head.burst;
        split_wrap_r       <= head_wrap;
      end
    end
  end

  assign o_idle = !head_valid && !split_active_r;

`ifndef SYNTHESIS
  a_take_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_take |-> o_req_valid);

  a_class_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_start && head.not_ready |-> check_valid);

  // Model the bursts that wait for their class; each takes the oldest class
  logic [ADDR_W-1:PAGE_W] checked_q    [$];
  logic [ADDR_W-1:PAGE_W] checked_head;
  logic                   checked_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checked_q.delete();
    end else begin
      if (check_pop && checked_q.size() != 0) begin
        void'(checked_q.pop_front());
      end
      if (check_push) begin
        checked_q.push_back(i_araddr[ADDR_W-1:PAGE_W]);
      end
    end
  end

  always_comb begin
    checked_any  = checked_q.size() != 0;
    checked_head = checked_any ? checked_q[0] : '0;
  end

  a_class_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_pop |-> checked_any && checked_head == head.addr[ADDR_W-1:PAGE_W]);

  a_no_err_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_start && head_err |-> !i_req_take);

  a_burst_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_push |-> i_arsize <= SIZE_W'(MAX_SIZE) && i_arburst != 2'b11 &&
      (i_arburst != AXI_BURST_FIXED || i_arlen <= AXI_LEN_W'(MAX_FIXED_LEN)));

  a_incr_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_push && i_arburst == AXI_BURST_INCR |->
      incr_in_page(
      i_araddr[PAGE_W-1:0], i_arlen, i_arsize
  ));

  a_wrap_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_push && i_arburst == AXI_BURST_WRAP |->
      (i_arlen == 8'd1 || i_arlen == 8'd3 || i_arlen == 8'd7 || i_arlen == 8'd15) &&
      (i_araddr[LANE_W-1:0] & size_mask(
      i_arsize
  )) == '0);

  a_lines_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid |-> head.lines <= LINES_W'(ROB_LINES));
`endif

endmodule
