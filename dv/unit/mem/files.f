-I../../../rtl/include
../../../rtl/lib/fl_rx_buf.v
../../../rtl/fl_mem.v
../../../rtl/chk/fl_rx_buf_chk.sv
../../../rtl/chk/fl_mem_chk.sv
tb_mem.sv
