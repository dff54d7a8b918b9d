+incdir+../../../rtl/include
../../../rtl/lib/fl_set_hash.v
../../../rtl/lib/fl_slice_hash.v
../../../rtl/fl_dat_fifo.v
../../../rtl/fl_mnt.v
../../../rtl/chk/fl_mnt_chk.sv
tb_mnt.sv
