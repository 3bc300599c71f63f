dv/formal/hdc_stage5_pass_sva.sv
dv/formal/hdc_bank_sva.sv
dv/formal/hdc_tracker_slice_sva.sv
dv/formal/hdc_tracker_sva.sv
dv/formal/hdc_bank_bind.sv
