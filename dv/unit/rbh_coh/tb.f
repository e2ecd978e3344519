rtl/lib/rbh_credit.v
rtl/rbh_coh_grant.v
rtl/rbh_coh.v
rtl/sva/rbh_coh_sva.sv
dv/unit/rbh_coh/tb_rbh_coh.sv
