-I../../../rtl/include
../../../rtl/lib/fl_ram_1r1w.v
../../../rtl/fl_wbb_ans.v
../../../rtl/fl_wbb_send.v
../../../rtl/fl_wbb.v
../../../rtl/chk/fl_wbb_chk.sv
tb_wbb.sv
