rtl/rbh_coh_mesi.v
rtl/rbh_snoop.v
rtl/sva/rbh_snoop_sva.sv
dv/unit/rbh_snoop/tb_rbh_snoop.sv
