-f rtl/rbh_top_st.f
rtl/rbh_top_smt2.v
dv/tb/tb_pkg.sv
dv/tb/tb_core_if.sv
dv/tb/tb_core_pkg.sv
dv/tb/tb_home.sv
dv/tb/tb_agent.sv
dv/tb/tb_top.sv
