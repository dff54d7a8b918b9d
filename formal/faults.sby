[options]
mode bmc
depth 20
aigsmt none

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D FL_MAINT -D FL_FILLED -D FL_QUICK -D FL_QUICK_NO_REGS -G BUILD=2 -I . --top fl_slice -F rtl/fl_rtl.f fl_slice_prop.sv
hierarchy -check -top fl_slice
proc
flatten
cd fl_slice
connect -port $driver$u_mnt.mnt_init_sent_q AD 1'1
connect -port $driver$u_mnt.mnt_ready_q AD 1'1
connect -port $driver$g_pipe[0].u_tag.u_ctl.tag_init_done_q AD 1'1
connect -port $driver$g_pipe[1].u_tag.u_ctl.tag_init_done_q AD 1'1
cd
delete -output
cutpoint w:u_dat.g_bank*.u_bank.s2_raw_q w:u_dat.g_bank*.u_bank.s2_syndrome_q
select -set keep c:u_slice_prop.p_one_dirty_copy c:u_slice_prop.p_dirty_kept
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
