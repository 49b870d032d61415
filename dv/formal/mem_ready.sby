[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top pt_mem_port pt_pkg.sv pt_find_first.sv pt_rr_arb.sv pt_credit_fifo.sv pt_mem_wr_table.sv pt_mem_rd_path.sv pt_mem_wr_path.sv pt_mem_port.sv mem_ready_props.sv
prep -top pt_mem_port

[files]
../../rtl/pt_pkg.sv
../../rtl/pt_find_first.sv
../../rtl/pt_rr_arb.sv
../../rtl/pt_credit_fifo.sv
../../rtl/pt_mem_wr_table.sv
../../rtl/pt_mem_rd_path.sv
../../rtl/pt_mem_wr_path.sv
../../rtl/pt_mem_port.sv
mem_ready_props.sv
