-f rtl/brg_top.f
rtl/sim/ICGx1_ASAP7_75t_R.sv
rtl/sim/fakeram7_2048x39.sv
rtl/sim/fakeram7_256x256.sv
rtl/sim/fakeram7_256x32.sv
rtl/common/brg_fifo_checker.sv
rtl/common/brg_tbl_ram_checker.sv
rtl/common/brg_delay_checker.sv
rtl/anger/brg_anger_checker.sv
rtl/coinc/brg_coinc_checker.sv
rtl/coinc/brg_coinc_flush_checker.sv
rtl/coinc/brg_coinc_gate_checker.sv
rtl/csr/brg_csr_checker.sv
rtl/energy/brg_energy_checker.sv
rtl/energy/brg_energy_hist_checker.sv
rtl/ingest/brg_ingest_checker.sv
rtl/ingest/brg_ingest_block_checker.sv
rtl/lm/brg_lm_checker.sv
rtl/lm/brg_lm_pack_checker.sv
rtl/live/brg_live_checker.sv
rtl/live/brg_live_randoms_checker.sv
rtl/match/brg_match_checker.sv
rtl/match/brg_match_walk_checker.sv
rtl/match/brg_match_walk_load_checker.sv
rtl/pulse/brg_pe_agen_checker.sv
rtl/pulse/brg_pe_bank_checker.sv
rtl/pulse/brg_pe_fetch_checker.sv
rtl/pulse/brg_pe_queue_checker.sv
rtl/pulse/brg_pe_retire_checker.sv
rtl/pulse/brg_pulse_eng_checker.sv
rtl/sort/brg_sort_checker.sv
rtl/xchg/brg_xchg_checker.sv
rtl/xchg/brg_xchg_import_checker.sv
rtl/xchg/brg_xchg_leaf_checker.sv
rtl/tdc/brg_tdc_checker.sv
rtl/top/brg_top_checker.sv
