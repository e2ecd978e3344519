rtl/rbh_arrays.v
rtl/rbh_victim.v
rtl/rbh_ldpipe.v
rtl/rbh_stpipe.v
rtl/rbh_mshr.v
rtl/rbh_wbuf.v
rtl/rbh_snoop.v
rtl/rbh_coh.v
rtl/rbh_sig.v
rtl/rbh_txctl.v
rtl/rbh_csr.v
rtl/rbh_cache.v
rtl/rbh_top_st.v
