+incdir+dv/env
dv/env/hfh_flow_cfg_pkg.sv
dv/env/hfh_regs_pkg.sv
dv/env/hfh_top_if.sv
dv/env/hfh_env_pkg.sv
