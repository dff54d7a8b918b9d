+incdir+../../../rtl/include
../../../rtl/lib/fl_set_hash.v
../../../rtl/fl_axs_arb.v
../../../rtl/fl_pfe.v
../../../rtl/chk/fl_pfe_chk.sv
tb_pfe.sv
