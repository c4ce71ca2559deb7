+incdir+rtl
rtl/evb_pkg.sv
rtl/evb_crc_pkg.sv
rtl/evb_ingress_pkg.sv
rtl/evb_secded_pkg.sv
rtl/evb_fifo.sv
rtl/evb_rr_arb.sv
rtl/evb_secded_enc.sv
rtl/evb_secded_dec.sv
rtl/evb_reset_sync.sv
rtl/evb_ram_pkg.sv
rtl/evb_ram_read_stage.sv
rtl/evb_ram_1rw.sv
rtl/evb_ram_1r1w.sv
rtl/evb_cell_packer.sv
rtl/evb_chain_tracker.sv
rtl/evb_ingress.sv
rtl/evb_alloc_bank.sv
rtl/evb_cell_alloc.sv
rtl/evb_write_steer.sv
rtl/evb_read_arb.sv
rtl/evb_buffer.sv
rtl/evb_desc_store.sv
rtl/evb_link_queue.sv
rtl/evb_link_store.sv
rtl/evb_walker.sv
rtl/evb_frag_store.sv
rtl/evb_table_pkg.sv
rtl/evb_watermarks.sv
rtl/evb_way_state.sv
rtl/evb_handle_state.sv
rtl/evb_handle_pool.sv
rtl/evb_table_errors.sv
rtl/evb_table_close.sv
rtl/evb_id_lookup.sv
rtl/evb_accept_queue.sv
rtl/evb_open_space.sv
rtl/evb_id_decide.sv
rtl/evb_id_window.sv
rtl/evb_id_lane.sv
rtl/evb_event_table.sv
rtl/evb_timeout.sv
rtl/evb_admit_room.sv
rtl/evb_admit.sv
rtl/evb_busy.sv
rtl/evb_dest_select.sv
rtl/evb_drr.sv
rtl/evb_sched_queues.sv
rtl/evb_sched_records.sv
rtl/evb_sched_commit.sv
rtl/evb_sched_dispatch.sv
rtl/evb_sched_release.sv
rtl/evb_sched_monitor.sv
rtl/evb_sched_hold.sv
rtl/evb_sched_spy.sv
rtl/evb_sched.sv
rtl/evb_pair_fifo.sv
rtl/evb_egress_walk.sv
rtl/evb_egress.sv
rtl/evb_spy.sv
rtl/evb_error_queue.sv
rtl/evb_csr_stats.sv
rtl/evb_csr_cfg.sv
rtl/evb_csr.sv
rtl/evb_top.sv
