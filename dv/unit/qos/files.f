+incdir+../../../rtl/include
../../../rtl/fl_qos.v
../../../rtl/chk/fl_qos_chk.sv
tb_qos.sv
