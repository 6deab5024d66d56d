rtl/common/brg_pkg.sv
rtl/common/brg_reg_pkg.sv
rtl/if/brg_single_if.sv
rtl/if/brg_beat_if.sv
rtl/if/brg_merge_if.sv
rtl/common/brg_clock_gate.sv
rtl/sim/ICGx1_ASAP7_75t_R.sv
rtl/sort/brg_sort.sv
rtl/sort/brg_sort_checker.sv
rtl/xchg/brg_xchg_pkg.sv
rtl/xchg/brg_xchg_node.sv
rtl/xchg/brg_xchg_queue.sv
rtl/xchg/brg_xchg_leaf.sv
rtl/xchg/brg_xchg_import.sv
rtl/xchg/brg_xchg_export.sv
rtl/xchg/brg_xchg_merge.sv
rtl/xchg/brg_xchg.sv
rtl/xchg/brg_xchg_checker.sv
rtl/xchg/brg_xchg_leaf_checker.sv
rtl/xchg/brg_xchg_import_checker.sv
dv/model/brg_model_pkg.sv
dv/xchg/brg_xchg_tb_if.sv
dv/xchg/brg_xchg_tb_pkg.sv
dv/xchg/brg_xchg_tb.sv
