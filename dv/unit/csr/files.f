+incdir+../../../rtl/include
../../../rtl/lib/fl_set_hash.v
../../../rtl/fl_csr.v
../../../rtl/chk/fl_csr_chk.sv
tb_csr.sv
