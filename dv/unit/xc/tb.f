${PT_ROOT}/dv/unit/xc/tb_xc.sv
