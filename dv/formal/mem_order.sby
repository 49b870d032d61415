[options]
mode bmc
depth 9

[engines]
abc bmc3

[script]
read_slang --top mem_order_check pt_pkg.sv pt_fifo.sv pt_find_first.sv pt_rr_arb.sv pt_mem_wr_table.sv pt_mem_rd_path.sv pt_mem_wr_path.sv mem_order_check.sv
prep -top mem_order_check

[files]
../../rtl/pt_pkg.sv
../../rtl/pt_fifo.sv
../../rtl/pt_find_first.sv
../../rtl/pt_rr_arb.sv
../../rtl/pt_mem_wr_table.sv
../../rtl/pt_mem_rd_path.sv
../../rtl/pt_mem_wr_path.sv
mem_order_check.sv
