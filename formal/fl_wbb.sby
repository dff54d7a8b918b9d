[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -G BUILD=2 -I . fl_ram_1r1w.v fl_set_hash.v fl_wbb_ans.v fl_wbb_send.v fl_wbb.v fl_wbb_prop.sv
prep -top fl_wbb

[files]
../rtl/include/fl_params.vh
../rtl/include/fl_defs.vh
../rtl/lib/fl_ram_1r1w.v
../rtl/lib/fl_set_hash.v
../rtl/fl_wbb_ans.v
../rtl/fl_wbb_send.v
../rtl/fl_wbb.v
fl_wbb_prop.sv
