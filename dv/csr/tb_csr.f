rtl/common/brg_pkg.sv
rtl/common/brg_reg_pkg.sv
rtl/if/brg_tbl_if.sv
rtl/sim/ICGx1_ASAP7_75t_R.sv
rtl/common/brg_clock_gate.sv
rtl/csr/brg_csr_apb.sv
rtl/csr/brg_csr_regs.sv
rtl/csr/brg_csr_tables.sv
rtl/csr/brg_csr_events.sv
rtl/csr/brg_csr_timebase.sv
rtl/csr/brg_csr_counters.sv
rtl/csr/brg_csr_snapshot.sv
rtl/csr/brg_csr.sv
rtl/csr/brg_csr_checker.sv
dv/csr/brg_csr_tb_if.sv
dv/model/brg_model_pkg.sv
dv/csr/brg_csr_tb_pkg.sv
dv/csr/tb_csr.sv
dv/csr/brg_regs_check.c
