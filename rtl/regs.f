rtl/pkg/bmj_pkg.sv
rtl/regs/bmj_apb_regs_pkg.sv
rtl/regs/bmj_apb_regs_counter.sv
rtl/regs/bmj_apb_regs_shadow.sv
rtl/regs/bmj_apb_regs_page.sv
rtl/regs/bmj_apb_regs.sv
