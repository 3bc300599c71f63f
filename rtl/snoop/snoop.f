rtl/snoop/hdc_snoop_pkg.sv
rtl/snoop/hdc_snoop_data.sv
rtl/snoop/hdc_snoop.sv
