[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -G BUILD=2 -I . fl_ecc_enc.v fl_ecc_dec.v fl_tag_s3.v fl_tag_s3_prop.sv
prep -top fl_tag_s3

[files]
../rtl/include/fl_params.vh
../rtl/include/fl_defs.vh
../rtl/include/fl_tag_req.vh
../rtl/lib/fl_ecc_enc.v
../rtl/lib/fl_ecc_dec.v
../rtl/fl_tag_s3.v
fl_tag_s3_prop.sv
