rtl/rbh_mshr_entry.v
rtl/rbh_mshr_alloc.v
rtl/rbh_mshr_rfb.v
rtl/rbh_mshr_wake.v
rtl/rbh_mshr.v
rtl/rbh_wbuf.v
rtl/sva/rbh_mshr_sva.sv
rtl/sva/rbh_wbuf_sva.sv
dv/unit/rbh_mshr/tb_rbh_mshr.sv
