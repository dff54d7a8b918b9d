[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -G BUILD=2 -I . fl_ram_1r1w.v fl_rx_buf.v fl_axs_arb.v fl_axs_turn_arb.v fl_axs_rob.v fl_axs_rob_prop.sv
prep -top fl_axs_rob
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
../rtl/fl_axs_arb.v
../rtl/fl_axs_turn_arb.v
../rtl/fl_axs_rob.v
fl_axs_rob_prop.sv
