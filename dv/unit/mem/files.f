-I../../../rtl/include
../../../rtl/fl_mem.v
../../../rtl/chk/fl_mem_chk.sv
tb_mem.sv
