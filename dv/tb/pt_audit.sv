// Slice backdoor for end-of-test audits

module pt_audit
  import pt_pkg::*;
  import pt_slice_pkg::*;
(
  input logic   i_clk,
  input slice_t i_slice_id
);

  import "DPI-C" context function void audit_register(input int slice);

  export "DPI-C" function audit_sv_tag;
  export "DPI-C" function audit_sv_sct;
  export "DPI-C" function audit_sv_pressure;

  // Correct the meta fields as the lookup does; error when the code is uncorrectable
  function automatic logic meta_fix(input slice_tag_t entry, output tag_meta_t meta);
    logic [TAG_META_W-1:0]   bits;
    logic [META_CHECK_W-1:0] syndrome;
    logic                    overall;
    logic                    hit;
    bits     = entry.meta;
    syndrome = meta_check(entry.meta) ^ entry.meta_ecc[META_CHECK_W-1:0];
    overall  = ^{entry.meta, entry.meta_ecc};
    hit      = 1'b0;
    for (int i = 0; i < TAG_META_W; i++) begin
      if (syndrome == META_POS[i]) begin
        bits[i] = !bits[i];
        hit     = 1'b1;
      end
    end
    meta = entry.meta;
    if (overall) begin
      if (hit) begin
        meta = tag_meta_t'(bits);
        return 1'b0;
      end
      return !($countones(syndrome) == 1) && syndrome != '0;
    end
    return syndrome != '0;
  endfunction

  // Bits 24:0 tag, 27:25 partition, 36:28 source set, 37 retained, 38 valid, 39 meta code
  // uncorrectable, 40 dirty
  function longint audit_sv_tag(input int set, input int way);
    slice_tag_t            entry;
    tag_meta_t             meta;
    logic                  meta_err;
    logic [SLICE_STATE_W-1:0] word;
    slice_state_t          state;
    set_t                  set_idx;
    logic [63:0]           result;
    set_idx = set_t'(set);
    entry   = '0;
    word    = '0;
    unique case (way)
      0: entry = slice_tag_t'(u_core.u_lookup.u_tag_array.g_way[0].u_ram.g_flops.mem_r[set_idx]);
      1: entry = slice_tag_t'(u_core.u_lookup.u_tag_array.g_way[1].u_ram.g_flops.mem_r[set_idx]);
      2: entry = slice_tag_t'(u_core.u_lookup.u_tag_array.g_way[2].u_ram.g_flops.mem_r[set_idx]);
      3: entry = slice_tag_t'(u_core.u_lookup.u_tag_array.g_way[3].u_ram.g_flops.mem_r[set_idx]);
      4: entry = slice_tag_t'(u_core.u_lookup.u_tag_array.g_way[4].u_ram.g_flops.mem_r[set_idx]);
      5: entry = slice_tag_t'(u_core.u_lookup.u_tag_array.g_way[5].u_ram.g_flops.mem_r[set_idx]);
      6: entry = slice_tag_t'(u_core.u_lookup.u_tag_array.g_way[6].u_ram.g_flops.mem_r[set_idx]);
      7: entry = slice_tag_t'(u_core.u_lookup.u_tag_array.g_way[7].u_ram.g_flops.mem_r[set_idx]);
      8: entry = slice_tag_t'(u_core.u_lookup.u_tag_array.g_way[8].u_ram.g_flops.mem_r[set_idx]);
      9: entry = slice_tag_t'(u_core.u_lookup.u_tag_array.g_way[9].u_ram.g_flops.mem_r[set_idx]);
      10: entry = slice_tag_t'(u_core.u_lookup.u_tag_array.g_way[10].u_ram.g_flops.mem_r[set_idx]);
      11: entry = slice_tag_t'(u_core.u_lookup.u_tag_array.g_way[11].u_ram.g_flops.mem_r[set_idx]);
      12: entry = slice_tag_t'(u_core.u_lookup.u_tag_array.g_way[12].u_ram.g_flops.mem_r[set_idx]);
      13: entry = slice_tag_t'(u_core.u_lookup.u_tag_array.g_way[13].u_ram.g_flops.mem_r[set_idx]);
      14: entry = slice_tag_t'(u_core.u_lookup.u_tag_array.g_way[14].u_ram.g_flops.mem_r[set_idx]);
      15: entry = slice_tag_t'(u_core.u_lookup.u_tag_array.g_way[15].u_ram.g_flops.mem_r[set_idx]);
      default: ;
    endcase
    unique case (set_idx[SET_W-1-:2])
      0: word = u_core.u_lookup.u_state_array.g_segment[0].u_ram.g_flops.mem_r[set_idx[SET_W-3:0]];
      1: word = u_core.u_lookup.u_state_array.g_segment[1].u_ram.g_flops.mem_r[set_idx[SET_W-3:0]];
      2: word = u_core.u_lookup.u_state_array.g_segment[2].u_ram.g_flops.mem_r[set_idx[SET_W-3:0]];
      3: word = u_core.u_lookup.u_state_array.g_segment[3].u_ram.g_flops.mem_r[set_idx[SET_W-3:0]];
      default: ;
    endcase
    state    = slice_state_t'(word);
    meta_err = meta_fix(entry, meta);
    result   = '0;
    result[24:0]  = entry.tag;
    result[27:25] = meta.part;
    result[36:28] = meta.src_set;
    result[37]    = meta.retained;
    result[38]    = meta.valid;
    result[39]    = meta_err;
    result[40]    = state.dirty[way];
    return result;
  endfunction

  // Slot k in bits 15k+14:15k: valid, destination set, count
  function longint audit_sv_sct(input int set);
    return longint'(u_core.u_lookup.u_sct.u_ram.g_flops.mem_r[set_t'(set)]);
  endfunction

  function int audit_sv_pressure(input int set);
    return int'(u_core.u_sc_pressure.count_r[set_t'(set)]);
  endfunction

  // Register this slice's scope under the number the slice has captured, once it is known
  int registered = -1;

  always @(posedge i_clk) begin
    if (!$isunknown(i_slice_id) && int'(i_slice_id) != registered) begin
      registered = int'(i_slice_id);
      audit_register(registered);
    end
  end

endmodule

bind pt_slice pt_audit u_audit (
  .i_clk     (i_clk),
  .i_slice_id(u_cfg.o_slice_id)
);
