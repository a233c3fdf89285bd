+incdir+rtl
rtl/ct_pkg.sv
rtl/ct_rst_sync.sv
rtl/ct_ram_sp.sv
rtl/ct_ram_1r1w.sv
rtl/ct_time.sv
rtl/ct_fifo.sv
rtl/ct_rr_arb.sv
rtl/ct_rx_parser.sv
rtl/ct_rx_cells.sv
rtl/ct_rx_port.sv
rtl/ct_lkp_hash.sv
rtl/ct_lkp_bank_table.sv
rtl/ct_sid_table.sv
rtl/ct_fdb_eval.sv
rtl/ct_fdb_engine.sv
rtl/ct_fdb.sv
rtl/ct_classify.sv
rtl/ct_stream_gate_resume.sv
rtl/ct_stream_gate_engine.sv
rtl/ct_stream_gates.sv
rtl/ct_meter.sv
rtl/ct_psfp.sv
rtl/ct_rcvy_step.sv
rtl/ct_rcvy.sv
rtl/ct_decide.sv
rtl/ct_buf_free_list.sv
rtl/ct_qm_next_frame.sv
rtl/ct_qm_release.sv
rtl/ct_buffer.sv
rtl/ct_queue_mgr.sv
rtl/ct_gcl_phase.sv
rtl/ct_gcl_eval.sv
rtl/ct_gcl_countdown.sv
rtl/ct_gcl_head.sv
rtl/ct_gcl_far.sv
rtl/ct_gcl_engine.sv
rtl/ct_gcl_window.sv
rtl/ct_gcl_check.sv
rtl/ct_gcl_tables.sv
rtl/ct_cbs.sv
rtl/ct_scheduler.sv
rtl/ct_tx_edit.sv
rtl/ct_tx_ctx.sv
rtl/ct_tx_port.sv
rtl/ct_stats_stream.sv
rtl/ct_stats.sv
rtl/ct_commit.sv
rtl/ct_cfg_table.sv
rtl/ct_tbl_route.sv
rtl/ct_cfg_port_regs.sv
rtl/ct_cfg_port.sv
rtl/ct_cfg.sv
rtl/ct_switch.sv
