dv/formal/hdc_snoop_sva.sv
dv/formal/hdc_snoop_bind.sv
