rtl/bank/hdc_bank_pkg.sv
rtl/bank/hdc_line_buf.sv
rtl/bank/hdc_data_array.sv
rtl/bank/hdc_plru.sv
rtl/bank/hdc_wait_order.sv
rtl/bank/hdc_wait_wake.sv
rtl/bank/hdc_wait_buf.sv
rtl/bank/hdc_tracker.sv
rtl/bank/hdc_tracker_slice.sv
rtl/bank/hdc_tag_pipe.sv
rtl/bank/hdc_bank_stage5_pass.sv
rtl/bank/hdc_bank_stage5.sv
rtl/bank/hdc_bank_rsp.sv
rtl/bank/hdc_bank_arb.sv
rtl/bank/hdc_bank_pass_buf.sv
rtl/bank/hdc_bank_pass_io.sv
rtl/bank/hdc_bank_data_path.sv
rtl/bank/hdc_bank_err.sv
rtl/bank/hdc_bank_front.sv
rtl/bank/hdc_bank_back.sv
rtl/bank/hdc_bank.sv
