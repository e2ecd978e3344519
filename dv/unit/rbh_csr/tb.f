rtl/rbh_csr.v
rtl/sva/rbh_csr_sva.sv
dv/unit/rbh_csr/tb_rbh_csr_bench.sv
dv/unit/rbh_csr/tb_rbh_csr.sv
