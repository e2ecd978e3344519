rtl/lib/rbh_credit.v
rtl/lib/rbh_h3.v
rtl/lib/rbh_ram_sp.v
rtl/lib/rbh_skid.v
rtl/rbh_arrays_tag.v
rtl/rbh_arrays_bank.v
rtl/rbh_arrays.v
rtl/rbh_coh.v
rtl/rbh_coh_grant.v
rtl/rbh_coh_mesi.v
rtl/rbh_csr.v
rtl/rbh_ld_replayq.v
rtl/rbh_ldpipe.v
rtl/rbh_mshr.v
rtl/rbh_mshr_alloc.v
rtl/rbh_mshr_entry.v
rtl/rbh_mshr_rfb.v
rtl/rbh_mshr_wake.v
rtl/rbh_sig.v
rtl/rbh_snoop.v
rtl/rbh_st_ccq.v
rtl/rbh_st_hold.v
rtl/rbh_st_port.v
rtl/rbh_st_smb.v
rtl/rbh_stpipe.v
rtl/rbh_txctl.v
rtl/rbh_victim.v
rtl/rbh_wbuf.v
rtl/rbh_cache.v
rtl/rbh_top_smt2.v
