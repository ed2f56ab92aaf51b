${PT_ROOT}/dv/unit/agent/tb_agent.sv
