[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -G BUILD=2 -I . fl_set_hash.v fl_tag_victim.v fl_tag_dec.v fl_tag_dec_prop.sv
prep -top fl_tag_dec

[files]
../rtl/include/fl_params.vh
../rtl/include/fl_defs.vh
../rtl/lib/fl_set_hash.v
../rtl/fl_tag_victim.v
../rtl/fl_tag_dec.v
fl_tag_dec_prop.sv
