-f rtl/est.f
dv/unit/est/netlist/bmj_est_observe.sv
