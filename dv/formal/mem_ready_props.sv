// Memory-ready properties of the memory port

module mem_ready_props (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_mem_ready,
  input logic o_m_arvalid,
  input logic i_m_arready,
  input logic o_m_awvalid,
  input logic i_m_awready,
  input logic o_m_wvalid,
  input logic i_m_wready,
  input logic o_m_wlast
);

  logic started_r = 1'b0;
  logic ar_wait_r;
  logic aw_wait_r;
  logic w_open_r;

  // Start in reset
  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Offers already made when memory-ready fell
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_wait_r <= 1'b0;
      aw_wait_r <= 1'b0;
      w_open_r  <= 1'b0;
    end else begin
      ar_wait_r <= o_m_arvalid && !i_m_arready;
      aw_wait_r <= o_m_awvalid && !i_m_awready;
      w_open_r  <= o_m_wvalid && !(i_m_wready && o_m_wlast);
    end
  end

  // No transfer is offered anew while memory-ready is low
  a_ar_ready :
  assert property (@(posedge i_clk) !i_rst_n || i_mem_ready || ar_wait_r || !o_m_arvalid);
  a_aw_ready :
  assert property (@(posedge i_clk) !i_rst_n || i_mem_ready || aw_wait_r || !o_m_awvalid);
  a_w_ready :
  assert property (@(posedge i_clk) !i_rst_n || i_mem_ready || w_open_r || !o_m_wvalid);

endmodule

bind pt_mem_port mem_ready_props u_ready_props (.*);
