[tasks]
prove: default
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc scorr; dc2; pdr
cover: smtbmc yices

[script]
read_slang --top mem_order_check pt_pkg.sv pt_find_first.sv pt_rr_arb.sv pt_mem_wr_table.sv pt_mem_rd_path.sv pt_mem_wr_path.sv mem_order_check.sv
prep -top mem_order_check
prove: setundef -init -zero w:u_rd.in_r w:u_rd.park_r w:u_rd.issue_r w:u_table.addr_r w:u_wr.buf_r

[files]
../../rtl/pt_pkg.sv
../../rtl/pt_find_first.sv
../../rtl/pt_rr_arb.sv
../../rtl/pt_mem_wr_table.sv
../../rtl/pt_mem_rd_path.sv
../../rtl/pt_mem_wr_path.sv
mem_order_check.sv
