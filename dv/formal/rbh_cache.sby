[tasks]
isolation_read isr ctl
isolation_data_wb idw wide
isolation_data_snoop ids wide
isolation_data_path idp wide
isolation_wbuf isw wide
commit com ctl
abort abt wide
swmr swr ctl
snoop snp ctl
snoop_data snd ctl
flash
woken_store wks
cover_control cover
cover_data cover
cover_order cover

[options]
ctl: mode bmc
wide: mode bmc
flash: mode prove
woken_store: mode prove
cover: mode cover
isolation_read: depth 14
isolation_data_wb: depth 12
isolation_data_snoop: depth 10
isolation_data_path: depth 12
isolation_wbuf: depth 9
commit: depth 12
abort: depth 9
swmr: depth 13
snoop: depth 16
snoop_data: depth 20
cover_control: depth 20
cover_data: depth 20
cover_order: depth 18
woken_store: depth 3
timeout 5400
~cover: aigsmt none

[engines]
ctl: abc scorr; dc2; bmc3 -c
wide: abc dc2; bmc3 -c
flash: abc scorr; dc2; pdr
wks: smtbmc yices
cover: smtbmc yices

[script]
# Drop the other tasks' checks by cell type and name. A name pattern alone
# also deletes design nets such as abort_point, which then become free inputs.
read_rtlil rbh_cache_formal.il
~isr: delete t:$check n:isolation_snoop_read n:isolation_evict_read %u %i
~idw: delete t:$check n:isolation_dat_wb_clean %i
~ids: delete t:$check n:isolation_dat_snoop_clean %i
~idp: delete t:$check n:isolation_dat_path %i
~isw: delete t:$check n:*.isolation_wbuf_clean %i
~com: delete t:$check n:commit_* %i
~abt: delete t:$check n:abort_* n:*.abort_* %u %i
~swr: delete t:$check n:swmr_* n:*.swmr_* %u %i
~snp: delete t:$check n:*.snoop_response_bound %i
~snd: delete t:$check n:*.snoop_data_bound %i
~flash: delete t:$check n:flash_* %i
~wks: delete t:$check n:order_* n:*.order_* %u %i
~cover: delete t:$check n:reach_* %i
cover: delete t:$check r:FLAVOR=assert %i
cover_control: delete t:$check n:reach_clean_copy_data n:reach_eviction_data n:reach_snoop_data n:reach_evict_read n:reach_clean_copy_victim %u %u %u %u %i
cover_data: delete t:$check n:reach_* %i n:reach_clean_copy_data n:reach_eviction_data n:reach_snoop_data n:reach_evict_read %u %u %u %d
cover_order: delete t:$check n:reach_* %i n:reach_clean_copy_victim %d
ctl: delete t:$check n:*.warm_data_clean %i
flash: delete t:$check n:*.warm_data_clean %i
woken_store: delete t:$check n:*.warm_data_clean %i

[files]
rbh_cache_formal.il
