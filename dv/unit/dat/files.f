-I../../../rtl/include
../../../rtl/lib/fl_ecc_enc.v
../../../rtl/lib/fl_ecc_fix.v
../../../rtl/lib/fl_ram_1rw.v
../../../rtl/lib/fl_rx_buf.v
../../../rtl/fl_dat_fifo.v
../../../rtl/fl_dat_bank_queue.v
../../../rtl/fl_dat_bank.v
../../../rtl/fl_dat.v
../../../rtl/chk/fl_dat_chk.sv
tb_dat.sv
