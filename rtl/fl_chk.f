chk/fl_axs_chk.sv
chk/fl_dat_chk.sv
chk/fl_mem_chk.sv
chk/fl_msh_chk.sv
chk/fl_tag_chk.sv
chk/fl_wbb_chk.sv
chk/fl_qos_chk.sv
chk/fl_thr_chk.sv
chk/fl_pfe_chk.sv
chk/fl_mnt_chk.sv
chk/fl_csr_err_chk.sv
chk/fl_csr_chk.sv
chk/fl_apb_chk.sv
chk/fl_rx_buf_chk.sv
