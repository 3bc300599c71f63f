rtl/ingress/hdc_ingress_pkg.sv
rtl/ingress/hdc_order_list.sv
rtl/ingress/hdc_ingress_arb.sv
rtl/ingress/hdc_ingress_ar.sv
rtl/ingress/hdc_ingress_aw.sv
rtl/ingress/hdc_ingress_b.sv
rtl/ingress/hdc_wlb.sv
rtl/ingress/hdc_rob.sv
rtl/ingress/hdc_ingress_drain.sv
rtl/ingress/hdc_ingress.sv
rtl/ingress/hdc_xbar_queue.sv
rtl/ingress/hdc_xbar.sv
