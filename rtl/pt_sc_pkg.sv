// Set-cooperation package

package pt_sc_pkg;
  import pt_pkg::*;

  // Add one retained line to slot of a row, creating the pointer to dest when new_ptr is set
  function automatic sct_row_t sct_inc(input sct_row_t row, input logic [SCT_SLOT_W-1:0] slot,
                                       input logic new_ptr, input set_t dest);
    sct_row_t result;
    result = row;
    if (new_ptr) begin
      result[slot].valid = 1'b1;
      result[slot].dest  = dest;
      result[slot].count = sct_count_t'(1);
    end else begin
      result[slot].count = row[slot].count + 1'b1;
    end
    return result;
  endfunction

  // Remove one retained line held in dest; the pointer is freed when its count reaches zero
  function automatic sct_row_t sct_dec(input sct_row_t row, input set_t dest);
    sct_row_t result;
    result = row;
    for (int k = 0; k < SCT_K; k++) begin
      if (row[k].valid && row[k].dest == dest) begin
        result[k].count = row[k].count - 1'b1;
        result[k].valid = row[k].count != sct_count_t'(1);
      end
    end
    return result;
  endfunction

endpackage
