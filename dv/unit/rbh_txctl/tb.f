rtl/rbh_txctl.v
rtl/sva/rbh_txctl_sva.sv
dv/unit/rbh_txctl/tb_rbh_txctl.sv
