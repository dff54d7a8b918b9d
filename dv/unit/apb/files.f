+incdir+../../../rtl/include
../../../rtl/fl_apb.v
../../../rtl/chk/fl_apb_chk.sv
tb_apb.sv
