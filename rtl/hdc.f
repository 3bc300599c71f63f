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
rtl/lib/hdc_ram_sp.sv
rtl/lib/hdc_ram_sp_array.sv
rtl/lib/hdc_ram_1r1w.sv
rtl/lib/hdc_ram_1r1w_array.sv
rtl/lib/hdc_fifo.sv
rtl/lib/hdc_skid.sv
rtl/lib/hdc_rr_arb.sv
rtl/lib/hdc_rr_arb_tree.sv
rtl/lib/hdc_rst_sync.sv
rtl/regs/hdc_regs.sv
-f rtl/ingress/hdc_ingress.f
-f rtl/bank/bank.f
-f rtl/link/link.f
-f rtl/snoop/snoop.f
-f rtl/hostmem/hostmem.f
-f rtl/maint/maint.f
-f rtl/errlog/errlog.f
rtl/top/hdc_top.sv
