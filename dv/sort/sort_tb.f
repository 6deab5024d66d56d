dv/sort/tb_sort.sv
