rtl/pt_pkg.sv
rtl/pt_data_pkg.sv
rtl/pt_ingress_pkg.sv
rtl/pt_mshr_pkg.sv
rtl/pt_regs_pkg.sv
rtl/pt_slice_pkg.sv
rtl/pt_sc_pkg.sv
rtl/pt_walk_pkg.sv
rtl/pt_data_array.sv
rtl/pt_data_bank.sv
rtl/pt_hazard_cam.sv
rtl/pt_ingress.sv
rtl/pt_ingress_pick.sv
rtl/pt_ingress_window.sv
rtl/pt_ingress_class.sv
rtl/pt_fifo.sv
rtl/pt_credit_tx.sv
rtl/pt_credit_fifo.sv
rtl/pt_rst_stage.sv
rtl/pt_ingress_rd.sv
rtl/pt_ingress_skid.sv
rtl/pt_ingress_wr.sv
rtl/pt_mem_port.sv
rtl/pt_mem_rd_path.sv
rtl/pt_mem_wr_path.sv
rtl/pt_mem_wr_table.sv
rtl/pt_rr_arb.sv
rtl/pt_mshr_entry.sv
rtl/pt_mshr_file.sv
rtl/pt_mshr_mem_rd.sv
rtl/pt_mshr_pass.sv
rtl/pt_mshr_answer.sv
rtl/pt_mshr_fill_buf.sv
rtl/pt_find_first.sv
rtl/pt_ram_1p.sv
rtl/pt_ram_1r1w.sv
rtl/pt_ram_row_sel.sv
rtl/pt_regs.sv
rtl/pt_regs_decode.sv
rtl/pt_regs_bank.sv
rtl/pt_regs_stash.sv
rtl/pt_err_log.sv
rtl/pt_counters.sv
rtl/pt_repl_select.sv
rtl/pt_repl_update.sv
rtl/pt_replay_queue.sv
rtl/pt_req_xbar.sv
rtl/pt_resp_xbar.sv
rtl/pt_return_queue.sv
rtl/pt_rob.sv
rtl/pt_secded_dec.sv
rtl/pt_secded_enc.sv
rtl/pt_slice.sv
rtl/pt_slice_cfg.sv
rtl/pt_slice_core.sv
rtl/pt_slice_arb.sv
rtl/pt_slice_ctrl.sv
rtl/pt_slice_fifo.sv
rtl/pt_slice_pressure_view.sv
rtl/pt_slice_tag_report.sv
rtl/pt_slice_lookup.sv
rtl/pt_slice_probe.sv
rtl/pt_slice_sct.sv
rtl/pt_slice_victim.sv
rtl/pt_state_array.sv
rtl/pt_sync.sv
rtl/pt_tag_array.sv
rtl/pt_tag_ecc.sv
rtl/pt_wbb.sv
rtl/pt_wtrk.sv
rtl/pt_sc_pressure.sv
rtl/pt_sc_decide.sv
rtl/pt_retq.sv
rtl/pt_walk_poison.sv
rtl/pt_walk_issue.sv
rtl/pt_set_walker.sv
rtl/pt_maint_ctrl.sv
rtl/pt_llc.sv
