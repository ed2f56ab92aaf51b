${PT_ROOT}/dv/unit/regs/tb_event_sum.sv
${PT_ROOT}/dv/unit/regs/tb_regs.sv
