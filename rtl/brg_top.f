rtl/common/brg_pkg.sv
rtl/common/brg_reg_pkg.sv
rtl/if/brg_ingest_if.sv
rtl/if/brg_event_if.sv
rtl/if/brg_anger_if.sv
rtl/if/brg_energy_if.sv
rtl/if/brg_hit_if.sv
rtl/if/brg_single_if.sv
rtl/if/brg_beat_if.sv
rtl/if/brg_merge_if.sv
rtl/if/brg_coinc_if.sv
rtl/if/brg_tbl_if.sv
rtl/common/brg_sync.sv
rtl/common/brg_clock_gate.sv
rtl/common/brg_fifo.sv
rtl/common/brg_ram_sp.sv
rtl/ingest/brg_adc_ingest.sv
rtl/pulse/brg_pulse_eng.sv
rtl/anger/brg_anger.sv
rtl/energy/brg_energy.sv
rtl/tdc/brg_tdc.sv
rtl/match/brg_match.sv
rtl/sort/brg_sort.sv
rtl/xchg/brg_xchg.sv
rtl/coinc/brg_coinc.sv
rtl/lm/brg_lm.sv
rtl/csr/brg_csr.sv
rtl/top/brg_top.sv
