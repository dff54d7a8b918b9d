[tasks]
writes maint
lines maint
dirty maint
refusal maint
levels maint
grant

[options]
mode bmc
writes: depth 18
lines: depth 19
dirty: depth 20
refusal: depth 20
levels: depth 40
grant: depth 28

[engines]
abc bmc3

[script]
maint: read_slang -D FORMAL -D FL_MAINT -G BUILD=2 -I . --top fl_slice -F rtl/fl_rtl.f fl_slice_prop.sv
grant: read_slang -D FORMAL -D FL_GRANT -G BUILD=2 -I . --top fl_slice -F rtl/fl_rtl.f fl_slice_prop.sv
hierarchy -check -top fl_slice
proc
flatten
delete -output
cutpoint w:u_dat.g_bank*.u_bank.s2_raw_q w:u_dat.g_bank*.u_bank.s2_syndrome_q
writes: select -set keep c:u_slice_prop.p_b_asked
lines: select -set keep c:u_slice_prop.p_one_mshr_per_line
dirty: select -set keep c:u_slice_prop.p_one_dirty_copy
refusal: select -set keep c:u_slice_prop.p_write_hit_refused
levels: select -set keep c:u_slice_prop.p_level_*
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
