-F ../../../rtl/fl_rtl.f
+incdir+../../../rtl/include
+incdir+../../tb
../../chk/fl_chk_pkg.sv
../../tb/fl_mem_init_pkg.sv
../../tb/model/fl_ref_pkg.sv
../../tb/fl_axi_if.sv
../../tb/fl_apb_if.sv
../../tb/fl_rst_if.sv
../../tb/fl_tb_pkg.sv
../../tb/fl_err_inject.sv
tb_inject.sv
