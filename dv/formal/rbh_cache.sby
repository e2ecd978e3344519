[tasks]
isolation_read isr ctl ci
isolation_data isd wide ci
commit com ctl ci
abort abt wide ci
swmr swr ctl ci
snoop snp ctl ci
flash ci
isolation_read_deep isr ctl deep
isolation_data_deep isd wide deep
swmr_deep swr ctl deep
snoop_deep snp ctl deep
cover_events cover
cover_eviction cover focus
cover_snoop cover focus

[options]
ctl: mode bmc
wide: mode bmc
flash: mode prove
cover: mode cover
isolation_read: depth 23
isolation_data: depth 23
commit: depth 24
abort: depth 23
swmr: depth 20
snoop: depth 33
isolation_read_deep: depth 32
isolation_data_deep: depth 32
swmr_deep: depth 34
snoop_deep: depth 40
cover: depth 34
ci: timeout 3600
deep: timeout 14400
cover: timeout 3600
~cover: aigsmt none

[engines]
ctl: abc scorr; dc2; bmc3 -c
wide: abc dc2; bmc3 -c
flash: abc scorr; dc2; pdr
cover: smtbmc yices

[script]
# Drop the other tasks' checks by cell type and name. A name pattern alone
# also deletes design nets such as abort_point, which then become free inputs.
read_rtlil rbh_cache_formal.il
~isr: delete t:$check n:isolation_snoop_read n:isolation_evict_read %u %i
~isd: delete t:$check n:isolation_dat_clean n:*.isolation_wbuf_clean %u %i
~com: delete t:$check n:commit_* %i
~abt: delete t:$check n:abort_* n:*.abort_* %u %i
~swr: delete t:$check n:swmr_* n:*.swmr_* %u %i
~snp: delete t:$check n:*.snoop_* %i
~flash: delete t:$check n:flash_* %i
~cover: delete t:$check n:reach_* %i
cover: delete t:$check r:FLAVOR=assert %i
~focus: delete t:$check n:focus_* %i
cover_snoop: delete t:$check n:focus_evict_* %i
cover_eviction: delete t:$check n:focus_snoop_* %i
cover_events: delete t:$check n:reach_snoop_* n:reach_eviction_* %u %i
cover_snoop: delete t:$check n:reach_* %i n:reach_snoop_* %d
cover_eviction: delete t:$check n:reach_* %i n:reach_eviction_* %d

[files]
rbh_cache_formal.il
