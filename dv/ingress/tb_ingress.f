+incdir+rtl/lib
rtl/pkg/hdc_cfg_pkg.sv
rtl/pkg/hdc_pkg.sv
rtl/lib/hdc_secded_pkg.sv
rtl/lib/hdc_ram_pkg.sv
rtl/lib/hdc_secded_enc.sv
rtl/lib/hdc_secded_dec.sv
rtl/lib/hdc_line_ecc_enc.sv
rtl/lib/hdc_line_ecc_dec.sv
rtl/lib/hdc_line_pecc_enc.sv
rtl/lib/hdc_line_pecc_dec.sv
rtl/lib/hdc_ram_1r1w.sv
rtl/lib/hdc_fifo.sv
rtl/lib/hdc_rr_arb.sv
-f rtl/ingress/hdc_ingress.f
dv/ingress/tb_ingress.sv
