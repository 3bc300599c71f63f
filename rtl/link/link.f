rtl/link/hdc_victim_pkg.sv
rtl/link/hdc_flip_pkg.sv
rtl/link/hdc_err_queue.sv
rtl/link/hdc_link_d2h.sv
rtl/link/hdc_link.sv
rtl/link/hdc_victim_grant.sv
rtl/link/hdc_victim_read.sv
rtl/link/hdc_victim_buf.sv
rtl/link/hdc_dmi_return.sv
rtl/link/hdc_dmi.sv
rtl/link/hdc_flip_queue.sv
rtl/link/hdc_flip_seq.sv
rtl/link/hdc_bias_miss.sv
rtl/link/hdc_bias_answer.sv
rtl/link/hdc_bias.sv
