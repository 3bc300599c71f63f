// Bind of the protocol assertions into the snoop engine.

bind hdc_snoop hdc_snoop_sva #(
    .CFG(CFG)
) u_snoop_sva (.*);
