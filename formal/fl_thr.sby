[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -G BUILD=2 -I . fl_thr.v fl_thr_prop.sv
prep -top fl_thr

[files]
../rtl/include/fl_params.vh
../rtl/include/fl_defs.vh
../rtl/fl_thr.v
fl_thr_prop.sv
