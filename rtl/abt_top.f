rtl/abt_pkg.sv
rtl/abt_bufm_pkg.sv
rtl/abt_egate_pkg.sv
rtl/common/abt_ram_sp.sv
rtl/common/abt_reset_sync.sv
rtl/common/abt_sync_fifo.sv
rtl/abt_bufm.sv
rtl/abt_bufm_admit.sv
rtl/abt_bufm_commit.sv
rtl/abt_bufm_data.sv
rtl/abt_bufm_free_arb.sv
rtl/abt_bufm_freelist.sv
rtl/abt_bufm_read.sv
rtl/abt_bufm_read_beat.sv
rtl/abt_bufm_write.sv
rtl/abt_csr.sv
rtl/abt_csr_config.sv
rtl/abt_csr_counter.sv
rtl/abt_csr_counters.sv
rtl/abt_csr_irq.sv
rtl/abt_csr_qbv.sv
rtl/abt_csr_table.sv
rtl/abt_csr_time.sv
rtl/abt_egate.sv
rtl/abt_egate_engine.sv
rtl/abt_egate_gcl.sv
rtl/abt_egate_list.sv
rtl/abt_egate_lookup.sv
rtl/abt_egate_queue.sv
rtl/abt_egate_remainder.sv
rtl/abt_egate_runs.sv
rtl/abt_egate_select.sv
rtl/abt_egate_switch.sv
rtl/abt_egate_tx.sv
rtl/abt_hold.sv
rtl/abt_hold_add.sv
rtl/abt_hold_admit.sv
rtl/abt_hold_cmp.sv
rtl/abt_hold_list.sv
rtl/abt_hold_release.sv
rtl/abt_hold_sorter.sv
rtl/abt_parse.sv
rtl/abt_parse_attr.sv
rtl/abt_parse_cam.sv
rtl/abt_parse_trailer.sv
rtl/abt_seq_age.sv
rtl/abt_seq.sv
rtl/abt_stamp.sv
rtl/abt_tbase.sv
rtl/abt_tbase_accum.sv
rtl/abt_top.sv
