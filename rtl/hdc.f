+incdir+rtl/lib
rtl/pkg/hdc_cfg_pkg.sv
rtl/pkg/hdc_pkg.sv
rtl/top/hdc_top.sv
