-I../../../rtl/include
../../tb/fl_mem_init_pkg.sv
../../tb/model/fl_ref_pkg.sv
tb_model.sv
