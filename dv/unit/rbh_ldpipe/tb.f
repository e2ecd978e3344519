rtl/lib/rbh_skid.v
rtl/rbh_ld_replayq.v
rtl/rbh_ldpipe.v
rtl/sva/rbh_ldpipe_sva.sv
dv/unit/rbh_ldpipe/tb_rbh_ldpipe.sv
