[tasks]
reach_victim filled reach
reach_buffer filled reach
reach_clean filled reach
reach_read filled reach
reach_merge filled reach
idle_reset
props filled

[options]
aigsmt none
mode bmc
reach: expect fail
reach: depth 20
idle_reset: depth 24
props: depth 16

[engines]
abc bmc3

[script]
filled: read_slang -D FORMAL -D FL_MAINT -D FL_FILLED -D FL_REACH -G BUILD=2 -I . --top fl_slice -F rtl/fl_rtl.f fl_slice_prop.sv
idle_reset: read_slang -D FORMAL -D FL_MAINT -G BUILD=2 -I . --top fl_slice -F rtl/fl_rtl.f fl_slice_prop.sv
hierarchy -check -top fl_slice
proc
flatten
filled: cd fl_slice
filled: connect -port $driver$u_mnt.mnt_init_sent_q AD 1'1
filled: connect -port $driver$u_mnt.mnt_ready_q AD 1'1
filled: connect -port $driver$g_pipe[0].u_tag.u_ctl.tag_init_done_q AD 1'1
filled: connect -port $driver$g_pipe[1].u_tag.u_ctl.tag_init_done_q AD 1'1
filled: cd
delete -output
cutpoint w:u_dat.g_bank*.u_bank.s2_raw_q w:u_dat.g_bank*.u_bank.s2_syndrome_q
reach_victim: select -set keep c:u_slice_prop.reach_victim_written
reach_buffer: select -set keep c:u_slice_prop.reach_line_from_buffer
reach_clean: select -set keep c:u_slice_prop.reach_range_clean_written
reach_read: select -set keep c:u_slice_prop.reach_read_miss_data
reach_merge: select -set keep c:u_slice_prop.reach_write_merged
idle_reset: select -set keep c:u_slice_prop.p_idle_consistent
props: select -set keep c:u_slice_prop.p_* c:u_slice_prop.p_level_* %d
chformal -assert -remove c:u_slice_prop.* @keep %d
opt_clean
memory -nomap
memory_map -formal
techmap t:$shiftx t:$shift
opt -fast
setundef -anyseq

[files]
rtl ../rtl
fl_slice_prop.sv
