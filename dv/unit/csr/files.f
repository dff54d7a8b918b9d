+incdir+../../../rtl/include
../../../rtl/lib/fl_set_hash.v
../../../rtl/fl_csr_err.v
../../../rtl/fl_csr_stat.v
../../../rtl/fl_csr.v
../../../rtl/chk/fl_csr_err_chk.sv
../../../rtl/chk/fl_csr_chk.sv
tb_csr.sv
