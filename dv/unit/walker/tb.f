+incdir+${PT_ROOT}/dv/unit/walker
${PT_ROOT}/dv/unit/walker/tb_walker_ref_pkg.sv
${PT_ROOT}/dv/unit/walker/tb_walker.sv
