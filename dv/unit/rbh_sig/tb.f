rtl/lib/rbh_h3.v
rtl/rbh_sig.v
rtl/sva/rbh_sig_sva.sv
dv/unit/rbh_sig/tb_rbh_sig.sv
