-I../../../rtl/include
../../../rtl/lib/fl_ram_1rw.v
../../../rtl/lib/fl_ram_1r1w.v
../../../rtl/lib/fl_ecc_enc.v
../../../rtl/lib/fl_ecc_dec.v
../../../rtl/lib/fl_set_hash.v
../../../rtl/lib/fl_rx_buf.v
../../../rtl/fl_tag_arb.v
../../../rtl/fl_tag_victim.v
../../../rtl/fl_tag_dec.v
../../../rtl/fl_tag_twb.v
../../../rtl/fl_tag_s1.v
../../../rtl/fl_tag_ctl.v
../../../rtl/fl_tag_s3.v
../../../rtl/fl_tag_s4.v
../../../rtl/fl_tag_s5_reg.v
../../../rtl/fl_tag_s5_commit.v
../../../rtl/fl_tag_s5_row.v
../../../rtl/fl_tag_s5_ans.v
../../../rtl/fl_tag_s5.v
../../../rtl/fl_tag.v
../../../rtl/chk/fl_tag_chk.sv
tb_tag.sv
