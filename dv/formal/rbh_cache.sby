[tasks]
isolation iso plain ci
commit com plain ci
abort abt plain ci
swmr swr plain ci
snoop snp ci
flash ci
isolation_deep iso plain deep
swmr_deep swr plain deep
snoop_deep snp deep
cover_events cover
cover_eviction cover focus
cover_snoop cover focus

[options]
plain: mode bmc
snp: mode bmc
flash: mode prove
cover: mode cover
isolation: depth 21
commit: depth 24
abort: depth 23
swmr: depth 16
snoop: depth 31
isolation_deep: depth 32
swmr_deep: depth 34
snoop_deep: depth 40
cover: depth 34
ci: timeout 1800
deep: timeout 7200
cover: timeout 3600
~cover: aigsmt none

[engines]
plain: abc bmc3
snp: abc scorr; dc2; bmc3
flash: abc scorr; dc2; pdr
cover: smtbmc yices

[script]
# Drop the other tasks' checks by cell type and name. A name pattern alone
# also deletes design nets such as abort_point, which then become free inputs.
read_rtlil rbh_cache_formal.il
~iso: delete t:$check n:isolation_* n:*.isolation_* %u %i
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
