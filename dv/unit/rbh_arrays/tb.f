rtl/lib/rbh_ram_sp.v
rtl/rbh_arrays_tag.v
rtl/rbh_arrays_bank.v
rtl/rbh_arrays.v
rtl/rbh_victim.v
rtl/sva/rbh_arrays_sva.sv
rtl/sva/rbh_victim_sva.sv
dv/unit/rbh_arrays/tb_rbh_arrays_env.sv
dv/unit/rbh_arrays/tb_rbh_arrays.sv
