+incdir+../../../rtl/include
../../../rtl/lib/fl_ram_1r1w.v
../../../rtl/lib/fl_rx_buf.v
../../../rtl/lib/fl_set_hash.v
../../../rtl/lib/fl_slice_hash.v
../../../rtl/fl_axs_arb.v
../../../rtl/fl_axs_turn_arb.v
../../../rtl/fl_axs_rsplit.v
../../../rtl/fl_axs_burst.v
../../../rtl/fl_axs_rob.v
../../../rtl/fl_axs_wr.v
../../../rtl/fl_axs.v
../../../rtl/chk/fl_axs_chk.sv
../../../rtl/chk/fl_rx_buf_chk.sv
tb_axs.sv
