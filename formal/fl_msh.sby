[tasks]
lines
answers

[options]
mode prove
depth 3

[engines]
lines: smtbmc yices
answers: smtbmc bitwuzla

[script]
lines: read_slang -D FORMAL -D FL_LINES -G BUILD=2 -I . fl_ram_1r1w.v fl_rx_buf.v fl_set_hash.v fl_msh_pick.v fl_msh_ent.v fl_msh_mrd.v fl_msh_buf.v fl_msh_tgt.v fl_msh_ans.v fl_msh.v fl_msh_prop.sv
answers: read_slang -D FORMAL -D FL_ANSWERS -G BUILD=2 -I . fl_ram_1r1w.v fl_rx_buf.v fl_set_hash.v fl_msh_pick.v fl_msh_ent.v fl_msh_mrd.v fl_msh_buf.v fl_msh_tgt.v fl_msh_ans.v fl_msh.v fl_msh_prop.sv
prep -top fl_msh
flatten
memory_map -formal
techmap t:$shiftx t:$shift
delete -output
opt -fast
setundef -anyseq

[files]
../rtl/include/fl_params.vh
../rtl/include/fl_defs.vh
../rtl/lib/fl_ram_1r1w.v
../rtl/lib/fl_rx_buf.v
../rtl/lib/fl_set_hash.v
../rtl/fl_msh_pick.v
../rtl/fl_msh_ent.v
../rtl/fl_msh_mrd.v
../rtl/fl_msh_buf.v
../rtl/fl_msh_tgt.v
../rtl/fl_msh_ans.v
../rtl/fl_msh.v
fl_msh_prop.sv
