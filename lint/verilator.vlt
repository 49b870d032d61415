`verilator_config

// The package holds the parameters of the whole block and its testbench, and
// a single build uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pt_pkg.sv"

// The address field functions return one field of a line address, so the
// other bits of their argument are not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pt_pkg.sv" -match "*Bits of function variable are not used: 'addr'*"

// PPROT is ignored by the register file, as the specification states.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pt_regs.sv" -match "*Signal is not used: 'i_pprot'*"

// Every unit gets the whole run-time configuration and reads only the fields
// it needs.
lint_off -rule UNUSEDSIGNAL -file "*" -match "*Bits of signal are not used: 'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*" -match "*Bits of function variable are not used: 'cfg'*"

// The set-cooperation package serves the pressure array, the decision, the
// retention queue and the set walker, and each uses only some of its parameters.
lint_off -rule UNUSEDPARAM -file "*rtl/pt_sc_pkg.sv"

// The retention decision reads the thresholds and the lowest sets of the sweep
// result, not its minimum and maximum.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pt_sc_decide.sv" -match "*Bits of signal are not used: 'i_sweep'*"
