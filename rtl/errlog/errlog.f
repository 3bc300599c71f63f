rtl/errlog/hdc_err_log.sv
