+incdir+.
mts_pkg.sv
mts_mac_pkg.sv
mts_lookup_pkg.sv
mts_gcl_pkg.sv
mts_ptp_pkg.sv
mts_csr_pkg.sv
mts_frer_pkg.sv
mts_ram_pkg.sv
mts_tx_editor_pkg.sv
mts_admission.sv
mts_buffer.sv
mts_cdc_event.sv
mts_cdc_fifo.sv
mts_cell_count_ram.sv
mts_cell_flush.sv
mts_cell_mgr.sv
mts_cell_pool.sv
mts_cell_release.sv
mts_core_port.sv
mts_crc32.sv
mts_csr.sv
mts_csr_counters.sv
mts_csr_inject.sv
mts_csr_read.sv
mts_csr_tables.sv
mts_ecc_codec.sv
mts_ecc_ram_1r1w.sv
mts_ecc_ram_sp.sv
mts_egress.sv
mts_egress_countdown.sv
mts_egress_projection.sv
mts_egress_reader.sv
mts_egress_select.sv
mts_egress_share.sv
mts_frer.sv
mts_frer_recovery.sv
mts_gate_adder.sv
mts_gate_ctrl.sv
mts_gate_divider.sv
mts_gate_engine.sv
mts_gate_sched.sv
mts_gcl_precompute.sv
mts_gcl_store.sv
mts_gmii_rx.sv
mts_gmii_tx.sv
mts_hsiao_dec.sv
mts_hsiao_enc.sv
mts_ingress.sv
mts_ingress_parser.sv
mts_ingress_port.sv
mts_lookup.sv
mts_mm_rx.sv
mts_mm_tx.sv
mts_port.sv
mts_ptp_clock.sv
mts_queue_heads.sv
mts_queue_mgr.sv
mts_ram_1r1w.sv
mts_ram_sp.sv
mts_reset_sync.sv
mts_rx_queue.sv
mts_switch_core.sv
mts_switch_top.sv
mts_sync.sv
mts_time_copy.sv
mts_tmr_copy.sv
mts_tmr_reg.sv
mts_tmr_vote.sv
mts_ts_capture.sv
mts_ts_fifo.sv
mts_tx_editor.sv
mts_tx_editor_reader.sv
mts_xgmii_rx.sv
mts_xgmii_tx.sv
