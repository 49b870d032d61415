// Credit channel receiver

module pt_credit_fifo #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 4
) (
  input logic i_clk,
  input logic i_rst_n,

  // Wire side: the sender's drive flops in, a credit flop out
  input  logic             i_valid,
  input  logic [WIDTH-1:0] i_data,
  output logic             o_credit,

  // Unit side
  output logic             o_valid,
  output logic [WIDTH-1:0] o_data,
  input  logic             i_pop,

  output logic o_empty
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned SEL_W = DEPTH + 1;
  localparam int unsigned SEL_CAPTURE = DEPTH;

  logic                          capture_valid_r;
  logic [  WIDTH-1:0]            capture_r;
  logic [  DEPTH-1:0][WIDTH-1:0] entry_r;
  logic [  PTR_W-1:0]            head_r;
  logic [  PTR_W-1:0]            tail_r;
  logic [COUNT_W-1:0]            stored_r;
  logic [COUNT_W-1:0]            count_r;
  logic                          valid_r;
  logic [  SEL_W-1:0]            sel_r;
  logic                          credit_r;
  (* keep *)logic                          credit_copy_r;

  logic                          bypass_pop;
  logic                          stored_pop;
  logic                          store;
  logic [  PTR_W-1:0]            head_nxt;
  logic [COUNT_W-1:0]            stored_nxt;
  logic [COUNT_W-1:0]            count_nxt;
  logic [  SEL_W-1:0]            sel_nxt;

  // Capture the wire. The payload flop has no enable, so the pin drives only its D inputs.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_valid_r <= 1'b0;
    end else begin
      capture_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    capture_r <= i_data;
  end

  // Split the pop between the bypass and the storage
  assign bypass_pop = i_pop && sel_r[SEL_CAPTURE];
  assign stored_pop = i_pop && !sel_r[SEL_CAPTURE];
  assign store      = capture_valid_r && !bypass_pop;

  // Write the captured entry at the tail. The write enable comes from flops alone: an entry
  // popped from the bypass is still written into the free tail entry, but the tail does not
  // move, so the slot stays free and the late pop stays off the storage's enables.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < DEPTH; k++) begin
      if (capture_valid_r && tail_r == PTR_W'(k)) begin
        entry_r[k] <= capture_r;
      end
    end
  end

  // Read the head through a one-hot select held in a flop: the capture flop while the storage
  // is empty, else the storage's head entry
  always_comb begin
    o_data = sel_r[SEL_CAPTURE] ? capture_r : '0;
    for (int k = 0; k < DEPTH; k++) begin
      o_data |= sel_r[k] ? entry_r[k] : '0;
    end
  end

  // Pointers and counts. count_r holds every entry the sender's credits cover: the capture
  // flop and the storage.
  assign head_nxt   = !stored_pop ? head_r : (head_r == PTR_W'(DEPTH - 1)) ? '0 : head_r + 1'b1;
  assign stored_nxt = stored_r + COUNT_W'(store) - COUNT_W'(stored_pop);
  assign count_nxt  = count_r + COUNT_W'(i_valid) - COUNT_W'(i_pop);

  always_comb begin
    sel_nxt = '0;
    if (stored_nxt == '0) begin
      sel_nxt[SEL_CAPTURE] = 1'b1;
    end else begin
      for (int k = 0; k < DEPTH; k++) begin
        sel_nxt[k] = head_nxt == PTR_W'(k);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r   <= '0;
      tail_r   <= '0;
      stored_r <= '0;
      count_r  <= '0;
      valid_r  <= 1'b0;
      sel_r    <= SEL_W'(1) << SEL_CAPTURE;
    end else begin
      if (store) begin
        tail_r <= (tail_r == PTR_W'(DEPTH - 1)) ? '0 : tail_r + 1'b1;
      end
      head_r   <= head_nxt;
      stored_r <= stored_nxt;
      count_r  <= count_nxt;
      valid_r  <= count_nxt != '0;
      sel_r    <= sel_nxt;
    end
  end

  // Return a credit for every entry taken. The idle status reads a copy of the credit flop, so
  // the flop at the pin drives the wire alone.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r      <= 1'b0;
      credit_copy_r <= 1'b0;
    end else begin
      credit_r      <= i_pop;
      credit_copy_r <= i_pop;
    end
  end

  assign o_valid  = valid_r;
  assign o_credit = credit_r;
  assign o_empty  = count_r == '0 && !credit_copy_r;

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $fatal(1, "pt_credit_fifo: DEPTH must be at least 2");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> count_r != COUNT_W'(DEPTH));

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));

  a_no_credit_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_credit);

  // The storage never overflows, and the capture flop never waits: it enters the storage or
  // leaves by the bypass in the cycle after the wire
  a_store_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store |-> stored_r != COUNT_W'(DEPTH));

  // No credit is created or lost: the credit count is the capture flop and the storage, and
  // every pop returns exactly one credit
  a_count_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r == stored_r + COUNT_W'(capture_valid_r));

  a_credit_per_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> o_credit == $past(
      i_pop
  ));

  a_credit_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_copy_r == credit_r);

  a_valid_flop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (count_r != '0));

  // The head select is one-hot and takes the bypass exactly while the storage is empty
  a_sel_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(sel_r));

  a_bypass_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_r[SEL_CAPTURE] == (stored_r == '0));

  a_head_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stored_r != '0 |-> sel_r[int'(head_r)]);

  a_bypass_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bypass_pop |-> capture_valid_r);

  // Entries leave in arrival order: the tail sits the stored count past the head
  a_tail_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(head_r) + 32'(stored_r)) % DEPTH == 32'(tail_r));
`endif

endmodule
