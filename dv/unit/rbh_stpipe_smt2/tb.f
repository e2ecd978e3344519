+define+RBH_STPIPE_SMT2
rtl/lib/rbh_skid.v
rtl/rbh_st_ccq.v
rtl/rbh_st_hold.v
rtl/rbh_st_port.v
rtl/rbh_st_smb.v
rtl/rbh_stpipe.v
rtl/sva/rbh_st_smb_sva.sv
rtl/sva/rbh_st_line_sva.sv
rtl/sva/rbh_stpipe_sva.sv
dv/unit/rbh_stpipe/tb_rbh_stpipe.sv
