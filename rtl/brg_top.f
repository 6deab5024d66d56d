rtl/common/brg_pkg.sv
rtl/common/brg_reg_pkg.sv
rtl/pulse/brg_pe_pkg.sv
rtl/xchg/brg_xchg_pkg.sv
rtl/if/brg_anger_if.sv
rtl/if/brg_beat_if.sv
rtl/if/brg_coinc_if.sv
rtl/if/brg_dead_if.sv
rtl/if/brg_energy_if.sv
rtl/if/brg_event_if.sv
rtl/if/brg_hit_if.sv
rtl/if/brg_ingest_if.sv
rtl/if/brg_live_if.sv
rtl/if/brg_merge_if.sv
rtl/if/brg_single_if.sv
rtl/if/brg_tbl_if.sv
rtl/common/brg_sync.sv
rtl/common/brg_clock_gate.sv
rtl/common/brg_fifo.sv
rtl/common/brg_ram_sp.sv
rtl/common/brg_tbl_ram.sv
rtl/ingest/brg_adc_ingest.sv
rtl/ingest/brg_ingest_block.sv
rtl/pulse/brg_pe_agen.sv
rtl/pulse/brg_pe_fetch.sv
rtl/pulse/brg_pe_mac.sv
rtl/pulse/brg_pe_peak.sv
rtl/pulse/brg_pe_queue.sv
rtl/pulse/brg_pe_retire.sv
rtl/pulse/brg_pe_store.sv
rtl/pulse/brg_pulse_eng.sv
rtl/anger/brg_anger.sv
rtl/anger/brg_recip_seed.sv
rtl/energy/brg_energy.sv
rtl/energy/brg_energy_hist.sv
rtl/tdc/brg_tdc.sv
rtl/tdc/brg_tdc_density.sv
rtl/match/brg_match.sv
rtl/match/brg_match_fifo.sv
rtl/match/brg_match_walk.sv
rtl/sort/brg_sort.sv
rtl/xchg/brg_xchg.sv
rtl/xchg/brg_xchg_export.sv
rtl/xchg/brg_xchg_import.sv
rtl/xchg/brg_xchg_leaf.sv
rtl/xchg/brg_xchg_merge.sv
rtl/xchg/brg_xchg_node.sv
rtl/xchg/brg_xchg_queue.sv
rtl/coinc/brg_coinc.sv
rtl/coinc/brg_coinc_delay.sv
rtl/coinc/brg_coinc_window.sv
rtl/lm/brg_lm_pack_acc.sv
rtl/lm/brg_lm_pack.sv
rtl/lm/brg_lm.sv
rtl/lm/brg_lm_format.sv
rtl/lm/brg_lm_tags.sv
rtl/live/brg_live_counts.sv
rtl/live/brg_live_randoms.sv
rtl/live/brg_live_sweep.sv
rtl/live/brg_live.sv
rtl/csr/brg_csr.sv
rtl/csr/brg_csr_apb.sv
rtl/csr/brg_csr_counters.sv
rtl/csr/brg_csr_events.sv
rtl/csr/brg_csr_regs.sv
rtl/csr/brg_csr_snapshot.sv
rtl/csr/brg_csr_tables.sv
rtl/csr/brg_csr_timebase.sv
rtl/top/brg_top.sv
