// Credit channel checks in the block

// The properties of the credit proof on every slice's request channel, from the request
// crossbar's sender to the slice's input buffer. The names below are resolved upwards from
// pt_llc, where the checker is bound.
module credit_bind_llc
  import pt_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n
);

  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_req
    credit_props #(
      .WIDTH  ($bits(line_req_t)),
      .CREDITS(REQ_CREDITS)
    ) u_props (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tx_count  (u_req_xbar.g_slice[s].u_tx.count_r),
      .i_tx_send   (u_req_xbar.g_slice[s].u_tx.send),
      .i_tx_data   (u_req_xbar.g_slice[s].u_tx.i_data),
      .i_tx_counted(u_req_xbar.g_slice[s].u_tx.credit_r),
      .i_tx_idle   (u_req_xbar.g_slice[s].u_tx.o_idle),
      .i_rx_count  (g_slice[s].u_slice.u_req_buf.count_r),
      .i_rx_arrive (g_slice[s].u_slice.u_req_buf.i_valid),
      .i_rx_valid  (g_slice[s].u_slice.u_req_buf.o_valid),
      .i_rx_data   (g_slice[s].u_slice.u_req_buf.o_data),
      .i_rx_pop    (g_slice[s].u_slice.u_req_buf.i_pop),
      .i_rx_empty  (g_slice[s].u_slice.u_req_buf.o_empty)
    );
  end

endmodule

bind pt_llc credit_bind_llc u_credit_check (
  .i_clk  (i_clk),
  .i_rst_n(rst_n)
);
