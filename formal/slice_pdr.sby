[tasks]
answers maint
lines maint
lines_held maint
lines_kind maint
dirty maint
refusal maint
victims maint
order maint
levels maint
memory maint
ready
grant

[options]
mode prove
lines_kind: depth 6

[engines]
~lines_kind: abc pdr
lines_kind: smtbmc yices

[script]
maint: read_slang -D FORMAL -D FL_MAINT -G BUILD=2 -I . --top fl_slice -F rtl/fl_rtl.f fl_slice_prop.sv
ready: read_slang -D FORMAL -D FL_PROGRESS -G BUILD=2 -I . --top fl_slice -F rtl/fl_rtl.f fl_slice_prop.sv
grant: read_slang -D FORMAL -D FL_GRANT -G BUILD=2 -I . --top fl_slice -F rtl/fl_rtl.f fl_slice_prop.sv
hierarchy -check -top fl_slice
proc
flatten
delete -output
cutpoint w:u_dat.g_bank*.u_bank.s2_raw_q w:u_dat.g_bank*.u_bank.s2_syndrome_q
answers: select -set keep c:u_slice_prop.p_r_asked c:u_slice_prop.p_r_last c:u_slice_prop.p_b_asked
lines: select -set keep c:u_slice_prop.p_one_mshr_per_line
lines_held: select -set keep c:u_slice_prop.p_one_mshr_per_line c:u_slice_prop.p_free_count c:u_slice_prop.p_alloc_new c:u_slice_prop.p_cmd_own_set
lines_kind: select -set keep c:u_slice_prop.p_one_mshr_per_line c:u_slice_prop.p_free_count c:u_slice_prop.p_alloc_new c:u_slice_prop.p_cmd_own_set
dirty: select -set keep c:u_slice_prop.p_one_dirty_copy
refusal: select -set keep c:u_slice_prop.p_write_hit_refused
victims: select -set keep c:u_slice_prop.p_victim_*
order: select -set keep c:u_slice_prop.p_r_order c:u_slice_prop.p_b_order
levels: select -set keep c:u_slice_prop.p_level_*
memory: select -set keep c:u_slice_prop.p_mem_*
ready: select -set keep c:u_slice_prop.p_read_ready c:u_slice_prop.p_read_first
grant: select -set keep c:u_slice_prop.p_read_grant
chformal -assert -remove c:u_slice_prop.p_* @keep %d
opt_clean
memory -nomap
memory_map -formal
techmap t:$shiftx t:$shift
opt -fast
setundef -anyseq

[files]
rtl ../rtl
fl_slice_prop.sv
