-f rtl/rbh_top_st.f
rtl/rbh_top_smt2.v
dv/dir/tb_dir.sv
