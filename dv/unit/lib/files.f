+incdir+../../../rtl/include
../../../rtl/lib/fl_ecc_enc.v
../../../rtl/lib/fl_ecc_dec.v
../../../rtl/lib/fl_ecc_fix.v
../../../rtl/lib/fl_set_hash.v
../../../rtl/lib/fl_slice_hash.v
../../../rtl/lib/fl_ram_1rw.v
../../../rtl/lib/fl_ram_1r1w.v
../../../rtl/lib/fl_reset_sync.v
../../../rtl/lib/fl_rx_buf.v
../../../rtl/fl_tag_arb.v
../../../rtl/fl_tag_s1.v
../../../rtl/chk/fl_rx_buf_chk.sv
tb_lib_ecc.sv
tb_lib_hash.sv
tb_lib_ram.sv
tb_lib_sync.sv
tb_lib_rx_buf.sv
tb_lib_tag_s1.sv
tb_lib.sv
