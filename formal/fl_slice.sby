[tasks]
safety maint
victims maint
tracked maint
quota
throttle maint
progress
grant

[options]
aigsmt none
safety: mode bmc
victims: mode bmc
quota: mode bmc
progress: mode bmc
grant: mode bmc
tracked: mode prove
throttle: mode prove
safety: depth 16
victims: depth 21
quota: depth 16
progress: depth 24
grant: depth 26

[engines]
safety: abc bmc3
victims: abc bmc3
quota: abc bmc3
progress: abc bmc3
grant: abc bmc3
tracked: abc pdr
throttle: abc pdr

[script]
maint: read_slang -D FORMAL -D FL_MAINT -G BUILD=2 -I . --top fl_slice -F rtl/fl_rtl.f fl_slice_prop.sv
progress: read_slang -D FORMAL -D FL_PROGRESS -G BUILD=2 -I . --top fl_slice -F rtl/fl_rtl.f fl_slice_prop.sv
grant: read_slang -D FORMAL -D FL_GRANT -G BUILD=2 -I . --top fl_slice -F rtl/fl_rtl.f fl_slice_prop.sv
quota: read_slang -D FORMAL -D FL_MAINT -D FL_QUOTA -G BUILD=2 -I . --top fl_slice -F rtl/fl_rtl.f fl_slice_prop.sv
hierarchy -check -top fl_slice
proc
flatten
quota: cd fl_slice
quota: connect -port $driver$u_csr.csr_mshr_max_q AD 64'h00000001_00000001
quota: connect -port $driver$u_qos.g_part[0].mshr_seen_q AD 7'd1
quota: connect -port $driver$u_qos.g_part[1].mshr_seen_q AD 7'd1
quota: cd
delete -output
cutpoint w:u_dat.g_bank*.u_bank.s2_raw_q w:u_dat.g_bank*.u_bank.s2_syndrome_q
victims: chformal -assert -remove c:u_slice_prop.p_* c:u_slice_prop.p_victim_* c:u_slice_prop.p_level_* %u %d
safety: chformal -assert -remove c:u_slice_prop.p_victim_* c:u_slice_prop.p_level_* c:u_slice_prop.p_dirty_kept c:u_slice_prop.p_idle_consistent
tracked: chformal -assert -remove c:u_slice_prop.p_* c:u_slice_prop.p_one_tracked_write %d
quota: chformal -assert -remove c:u_slice_prop.p_* c:u_slice_prop.p_one_mshr_per_line c:u_slice_prop.p_free_count c:u_slice_prop.p_alloc_new c:u_slice_prop.p_cmd_own_set c:u_slice_prop.p_target_* c:u_slice_prop.p_r_asked c:u_slice_prop.p_r_last c:u_slice_prop.p_b_asked %u %u %u %u %u %u %u %d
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
