rtl/common/brg_pkg.sv
rtl/common/brg_reg_pkg.sv
rtl/if/brg_merge_if.sv
rtl/if/brg_coinc_if.sv
rtl/if/brg_live_if.sv
rtl/common/brg_sync.sv
rtl/common/brg_clock_gate.sv
rtl/common/brg_fifo.sv
rtl/sim/ICGx1_ASAP7_75t_R.sv
rtl/common/brg_fifo_checker.sv
rtl/coinc/brg_coinc_window.sv
rtl/coinc/brg_coinc_delay.sv
rtl/coinc/brg_coinc.sv
rtl/lm/brg_lm_pack_acc.sv
rtl/lm/brg_lm_pack.sv
rtl/lm/brg_lm.sv
rtl/lm/brg_lm_format.sv
rtl/lm/brg_lm_tags.sv
rtl/csr/brg_csr_snapshot.sv
rtl/coinc/brg_coinc_checker.sv
rtl/coinc/brg_coinc_flush_checker.sv
rtl/coinc/brg_coinc_gate_checker.sv
rtl/lm/brg_lm_checker.sv
rtl/lm/brg_lm_pack_checker.sv
dv/model/brg_model_pkg.sv
dv/coinc/brg_coinc_tb_pkg.sv
dv/coinc/brg_coinc_tb.sv
