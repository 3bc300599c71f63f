// Coverage writer bound into the top of every testbench.

bind hdc_top hdc_cov_dump u_cov_dump ();
bind hdc_bank_tb hdc_cov_dump u_cov_dump ();
bind hdc_hostmem_tb hdc_cov_dump u_cov_dump ();
bind tb_ingress hdc_cov_dump u_cov_dump ();
bind tb_secded hdc_cov_dump u_cov_dump ();
bind tb_ram hdc_cov_dump u_cov_dump ();
bind tb_flow hdc_cov_dump u_cov_dump ();
bind tb_regs hdc_cov_dump u_cov_dump ();
bind tb_link hdc_cov_dump u_cov_dump ();
bind tb_victim_buf hdc_cov_dump u_cov_dump ();
bind tb_victim_queue hdc_cov_dump u_cov_dump ();
bind tb_victim_hbm_queue hdc_cov_dump u_cov_dump ();
bind tb_victim_err_wait hdc_cov_dump u_cov_dump ();
bind tb_dmi hdc_cov_dump u_cov_dump ();
bind tb_dmi_ecc hdc_cov_dump u_cov_dump ();
bind tb_bias hdc_cov_dump u_cov_dump ();
bind tb_snoop hdc_cov_dump u_cov_dump ();
bind tb_maint hdc_cov_dump u_cov_dump ();
bind tb_err_log hdc_cov_dump u_cov_dump ();
