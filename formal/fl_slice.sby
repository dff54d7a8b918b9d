[tasks]
safety maint
victims maint
tracked maint
progress
grant

[options]
~tracked: mode bmc
tracked: mode prove
safety: depth 16
victims: depth 21
progress: depth 24
grant: depth 26

[engines]
~tracked: abc bmc3
tracked: abc pdr

[script]
maint: read_slang -D FORMAL -D FL_MAINT -G BUILD=2 -I . --top fl_slice -F rtl/fl_rtl.f fl_slice_prop.sv
progress: read_slang -D FORMAL -D FL_PROGRESS -G BUILD=2 -I . --top fl_slice -F rtl/fl_rtl.f fl_slice_prop.sv
grant: read_slang -D FORMAL -D FL_GRANT -G BUILD=2 -I . --top fl_slice -F rtl/fl_rtl.f fl_slice_prop.sv
hierarchy -check -top fl_slice
proc
flatten
delete -output
cutpoint w:u_dat.g_bank*.u_bank.s2_raw_q w:u_dat.g_bank*.u_bank.s2_syndrome_q
victims: chformal -assert -remove c:u_slice_prop.p_* c:u_slice_prop.p_victim_* c:u_slice_prop.p_level_* %u %d
safety: chformal -assert -remove c:u_slice_prop.p_victim_* c:u_slice_prop.p_level_*
tracked: chformal -assert -remove c:u_slice_prop.p_* c:u_slice_prop.p_one_tracked_write %d
opt_clean
memory -nomap
memory_map -formal
techmap t:$shiftx t:$shift
opt -fast
setundef -anyseq

[files]
rtl ../rtl
fl_slice_prop.sv
