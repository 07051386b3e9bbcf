-F common/common.f
port/ptl_link_rx.sv
port/ptl_link_rx_deliver.sv
port/ptl_link_init.sv
port/ptl_link_hold.sv
port/ptl_link_replay.sv
port/ptl_link_tx_ctx.sv
port/ptl_link_tx_blocks.sv
port/ptl_link_tx_frame.sv
port/ptl_link_tx.sv
port/ptl_link_stats.sv
port/ptl_link.sv
port/ptl_xgmac_rx.sv
port/ptl_xgmac_rx_tag.sv
port/ptl_xgmac_rx_push.sv
port/ptl_xgmac_fault.sv
port/ptl_xgmac_tx_frame.sv
port/ptl_xgmac_tx_fcs.sv
port/ptl_xgmac_tx_enc.sv
port/ptl_xgmac.sv
port/ptl_host_in.sv
port/ptl_host_out.sv
port/ptl_host.sv
core/ptl_ingress_pick.sv
core/ptl_ingress_ctx.sv
core/ptl_ingress.sv
core/ptl_parser.sv
core/ptl_fdb_pkg.sv
core/ptl_fdb_hash.sv
core/ptl_fdb_engine.sv
core/ptl_fdb_window.sv
core/ptl_fdb.sv
core/ptl_bufmgr_pkg.sv
core/ptl_bufmgr_cellram.sv
core/ptl_bufmgr_freelist.sv
core/ptl_bufmgr_desc.sv
core/ptl_bufmgr_frame.sv
core/ptl_bufmgr_walk.sv
core/ptl_bufmgr.sv
core/ptl_stream_pkg.sv
core/ptl_psfp_window.sv
core/ptl_psfp.sv
core/ptl_frer_queue.sv
core/ptl_frer.sv
core/ptl_frer_count.sv
core/ptl_admit.sv
core/ptl_thresholds.sv
core/ptl_eqm_tag.sv
core/ptl_eqm.sv
core/ptl_gate_pkg.sv
core/ptl_gate_phase.sv
core/ptl_gate_window.sv
core/ptl_gate_walk.sv
core/ptl_gate_port.sv
core/ptl_gate_track.sv
core/ptl_cbs.sv
core/ptl_gate.sv
core/ptl_sched_putback.sv
core/ptl_sched_window.sv
core/ptl_sched_backlog.sv
core/ptl_sched_late.sv
core/ptl_sched.sv
core/ptl_egress_reader.sv
core/ptl_egress.sv
core/ptl_timebase.sv
core/ptl_regs.sv
core/ptl_irq.sv
core/ptl_stats_bank.sv
core/ptl_stats_drops.sv
core/ptl_stats.sv
core/ptl_credit_pkg.sv
core/ptl_credit_window.sv
core/ptl_credit_tx.sv
core/ptl_credit_sums.sv
core/ptl_credit_grant.sv
core/ptl_credit.sv
core/ptl_link_loss.sv
core/ptl_host_loss.sv
core/ptl_port_events.sv
core/ptl_count_sampler.sv
ptl_hub.sv
