-I../../../rtl/include
../fl_mem_init_pkg.sv
fl_ref_pkg.sv
fl_commit_mon.sv
fl_thr_mon.sv
fl_mem_mon.sv
fl_ref_bind.sv
