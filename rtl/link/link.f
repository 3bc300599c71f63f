rtl/link/hdc_victim_pkg.sv
rtl/link/hdc_link.sv
rtl/link/hdc_victim_grant.sv
rtl/link/hdc_victim_read.sv
rtl/link/hdc_victim_buf.sv
rtl/link/hdc_dmi.sv
rtl/link/hdc_bias.sv
