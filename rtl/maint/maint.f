rtl/maint/hdc_maint.sv
