+incdir+../../../rtl/include
../../../rtl/fl_thr.v
../../../rtl/chk/fl_thr_chk.sv
tb_thr.sv
