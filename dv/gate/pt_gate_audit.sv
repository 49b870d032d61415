// Audit stand-in for the netlist

module pt_gate_audit ();

  export "DPI-C" function audit_sv_tag;
  export "DPI-C" function audit_sv_sct;
  export "DPI-C" function audit_sv_pressure;

  // Answer zero for every read. No slice registers itself, because the netlist
  // has no slice module to bind to, so the testbench reports the audit as not
  // available and fails any test that needs it.
  function longint audit_sv_tag(input int set, input int way);
    return '0;
  endfunction

  function longint audit_sv_sct(input int set);
    return '0;
  endfunction

  function int audit_sv_pressure(input int set);
    return 0;
  endfunction

endmodule

bind pt_llc pt_gate_audit u_gate_audit ();
