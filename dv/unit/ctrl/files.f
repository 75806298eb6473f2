rtl/ion_pkg.sv
rtl/lib/ion_fifo.sv
rtl/ion_ctrl_regs.sv
rtl/ion_ctrl_fetch.sv
rtl/ion_ctrl_admit.sv
rtl/ion_ctrl.sv
dv/unit/ctrl/tb_ctrl_if.sv
dv/unit/ctrl/tb_ctrl_pkg.sv
dv/unit/ctrl/tb_ctrl.sv
dv/unit/ctrl/ion_regs_check.c
