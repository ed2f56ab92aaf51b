${PT_ROOT}/dv/unit/regs/tb_regs.sv
