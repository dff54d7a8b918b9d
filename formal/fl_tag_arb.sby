[tasks]
all
probe

[options]
mode prove
depth 4

[engines]
all: smtbmc yices
probe: abc pdr

[script]
all: read_slang -D FORMAL -G BUILD=2 -I . fl_tag_arb.v fl_tag_arb_prop.sv
probe: read_slang -D FORMAL -D FL_PROBE_ONLY -G BUILD=2 -I . fl_tag_arb.v fl_tag_arb_prop.sv
prep -top fl_tag_arb

[files]
../rtl/include/fl_params.vh
../rtl/fl_tag_arb.v
fl_tag_arb_prop.sv
