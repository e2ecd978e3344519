rtl/sva/rbh_arrays_sva.sv
rtl/sva/rbh_coh_sva.sv
rtl/sva/rbh_csr_sva.sv
rtl/sva/rbh_ldpipe_sva.sv
rtl/sva/rbh_mshr_sva.sv
rtl/sva/rbh_sig_sva.sv
rtl/sva/rbh_snoop_sva.sv
rtl/sva/rbh_st_smb_sva.sv
rtl/sva/rbh_st_line_sva.sv
rtl/sva/rbh_stpipe_sva.sv
rtl/sva/rbh_txctl_sva.sv
rtl/sva/rbh_victim_sva.sv
rtl/sva/rbh_wbuf_sva.sv
rtl/sva/rbh_cover.sv
rtl/sva/rbh_cache_sva.sv
