[tasks]
safety maint
victims maint
tracked maint
throttle maint
progress
grant

[options]
safety: mode bmc
victims: mode bmc
progress: mode bmc
grant: mode bmc
tracked: mode prove
throttle: mode prove
safety: depth 16
victims: depth 21
progress: depth 24
grant: depth 26

[engines]
safety: abc bmc3
victims: abc bmc3
progress: abc bmc3
grant: abc bmc3
tracked: abc pdr
throttle: abc pdr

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
throttle: cutpoint w:u_thr.csr_part_* w:u_thr.tag_ev_*
throttle: chformal -assume -remove c:u_slice_prop.* c:u_slice_prop.as_reset %d
throttle: chformal -assert -remove c:u_slice_prop.p_* c:u_slice_prop.p_level_* %d
opt_clean
memory -nomap
memory_map -formal
techmap t:$shiftx t:$shift
opt -fast
setundef -anyseq

[files]
rtl ../rtl
fl_slice_prop.sv
