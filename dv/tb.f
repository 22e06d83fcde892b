+incdir+dv/tb
dv/tb/bmj_tb_port_if.sv
dv/tb/bmj_tb_apb_if.sv
dv/tb/bmj_tb_pkg.sv
dv/tb/bmj_tb_probe.sv
dv/tb/bmj_tb_top_chk.sv
dv/tb/bmj_tb.sv
