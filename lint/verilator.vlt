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
