+incdir+include
lib/fl_reset_sync.v
lib/fl_ram_1rw.v
lib/fl_ram_1r1w.v
lib/fl_ecc_enc.v
lib/fl_ecc_dec.v
lib/fl_ecc_fix.v
lib/fl_set_hash.v
lib/fl_slice_hash.v
lib/fl_rx_buf.v
fl_axs_arb.v
fl_axs_turn_arb.v
fl_axs_rsplit.v
fl_axs_burst.v
fl_axs_wr.v
fl_axs_rob.v
fl_axs.v
fl_tag_arb.v
fl_tag_victim.v
fl_tag_dec.v
fl_tag_twb.v
fl_tag_s1.v
fl_tag_ctl.v
fl_tag_s3.v
fl_tag_s4.v
fl_tag_s5_reg.v
fl_tag_s5_commit.v
fl_tag_s5_row.v
fl_tag_s5_ans.v
fl_tag_s5.v
fl_tag.v
fl_dat_fifo.v
fl_dat_bank_queue.v
fl_dat_bank.v
fl_dat.v
fl_msh_pick.v
fl_msh_ent.v
fl_msh_mrd.v
fl_msh_buf.v
fl_msh_tgt.v
fl_msh_ans.v
fl_msh.v
fl_wbb_ans.v
fl_wbb_send.v
fl_wbb.v
fl_mem.v
fl_pfe.v
fl_thr.v
fl_qos.v
fl_mnt.v
fl_csr_err.v
fl_csr_stat.v
fl_csr.v
fl_apb.v
fl_slice.v
fl_top.v
