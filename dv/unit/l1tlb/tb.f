${PT_ROOT}/dv/unit/l1tlb/tb_l1tlb_model_pkg.sv
${PT_ROOT}/dv/unit/l1tlb/tb_l1tlb.sv
