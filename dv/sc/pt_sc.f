rtl/pt_pkg.sv
rtl/pt_sc_pkg.sv
rtl/pt_find_first.sv
rtl/pt_sc_pressure.sv
rtl/pt_sc_decide.sv
rtl/pt_retq.sv
