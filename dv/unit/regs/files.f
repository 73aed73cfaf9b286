+incdir+rtl/lib
rtl/dkt_pkg.sv
dv/unit/regs/regs_dpi.c
dv/unit/regs/regs_model.c
dv/model/dkt_model.c
dv/unit/common/tb_unit_pkg.sv
dv/unit/regs/tb_regs.sv
