rtl/common/bmj_ram_out.sv
rtl/common/bmj_ram_sp.sv
rtl/common/bmj_ram_1r1w.sv
-f rtl/macros.f
rtl/chk/bmj_ram_chk.sv
rtl/chk/bmj_ram_sp_chk.sv
dv/unit/ram/tb_ram_read_valid.sv
dv/unit/ram/tb_ram_sp_case.sv
dv/unit/ram/tb_ram_1r1w_case.sv
dv/unit/ram/tb_ram.sv
