[tasks]
read_miss_data
victim_written
line_from_buffer
range_clean_written
victim_quick
range_clean_quick

[options]
mode bmc
read_miss_data: depth 26
victim_written: depth 26
line_from_buffer: depth 26
range_clean_written: depth 26
victim_quick: depth 40
range_clean_quick: depth 40

[engines]
abc bmc3

[script]
read_miss_data: read_slang -D FORMAL -D FL_MAINT -D FL_REACH -G BUILD=2 -I . --top fl_slice -F rtl/fl_rtl.f fl_slice_prop.sv
victim_written: read_slang -D FORMAL -D FL_MAINT -D FL_REACH -G BUILD=2 -I . --top fl_slice -F rtl/fl_rtl.f fl_slice_prop.sv
line_from_buffer: read_slang -D FORMAL -D FL_MAINT -D FL_REACH -G BUILD=2 -I . --top fl_slice -F rtl/fl_rtl.f fl_slice_prop.sv
range_clean_written: read_slang -D FORMAL -D FL_MAINT -D FL_REACH -G BUILD=2 -I . --top fl_slice -F rtl/fl_rtl.f fl_slice_prop.sv
victim_quick: read_slang -D FORMAL -D FL_MAINT -D FL_REACH -D FL_QUICK -G BUILD=2 -I . --top fl_slice -F rtl/fl_rtl.f fl_slice_prop.sv
range_clean_quick: read_slang -D FORMAL -D FL_MAINT -D FL_REACH -D FL_QUICK -D FL_QUICK_WRITES -G BUILD=2 -I . --top fl_slice -F rtl/fl_rtl.f fl_slice_prop.sv
hierarchy -check -top fl_slice
proc
flatten
delete -output
cutpoint w:u_dat.g_bank*.u_bank.s2_raw_q w:u_dat.g_bank*.u_bank.s2_syndrome_q
read_miss_data: chformal -assert -remove c:u_slice_prop.* c:u_slice_prop.reach_read_miss_data %d
victim_written: chformal -assert -remove c:u_slice_prop.* c:u_slice_prop.reach_victim_written %d
line_from_buffer: chformal -assert -remove c:u_slice_prop.* c:u_slice_prop.reach_line_from_buffer %d
range_clean_written: chformal -assert -remove c:u_slice_prop.* c:u_slice_prop.reach_range_clean_written %d
victim_quick: chformal -assert -remove c:u_slice_prop.* c:u_slice_prop.reach_victim_written %d
range_clean_quick: chformal -assert -remove c:u_slice_prop.* c:u_slice_prop.reach_range_clean_written %d
opt_clean
memory -nomap
memory_map -formal
techmap t:$shiftx t:$shift
opt -fast
setundef -anyseq

[files]
rtl ../rtl
fl_slice_prop.sv
