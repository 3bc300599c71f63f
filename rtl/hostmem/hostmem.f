rtl/hostmem/hdc_hostmem_pkg.sv
rtl/hostmem/hdc_hostmem_buf.sv
rtl/hostmem/hdc_hostmem_alloc.sv
rtl/hostmem/hdc_hostmem_issue.sv
rtl/hostmem/hdc_hostmem_order.sv
rtl/hostmem/hdc_hostmem_trk.sv
rtl/hostmem/hdc_hostmem.sv
