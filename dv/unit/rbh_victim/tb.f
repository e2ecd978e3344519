rtl/rbh_victim.v
rtl/sva/rbh_victim_sva.sv
dv/unit/rbh_victim/tb_rbh_victim_env.sv
dv/unit/rbh_victim/tb_rbh_victim.sv
