${PT_ROOT}/dv/unit/l2tlb/tb_l2tlb.sv
