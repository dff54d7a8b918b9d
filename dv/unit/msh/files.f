-I../../../rtl/include
../../../rtl/lib/fl_ram_1r1w.v
../../../rtl/lib/fl_rx_buf.v
../../../rtl/fl_msh_pick.v
../../../rtl/fl_msh_ent.v
../../../rtl/fl_msh_mrd.v
../../../rtl/fl_msh_buf.v
../../../rtl/fl_msh_tgt.v
../../../rtl/fl_msh_ans.v
../../../rtl/fl_msh.v
../../../rtl/chk/fl_msh_chk.sv
tb_msh.sv
