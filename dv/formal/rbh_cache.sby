[tasks]
isolation plain
commit plain
abort plain
swmr plain
snoop
flash
reach_commit reach
reach_abort reach
reach_snoop reach
reach_writeback reach

[options]
~flash: mode bmc
flash: mode prove
isolation: depth 21
commit: depth 24
abort: depth 21
swmr: depth 16
snoop: depth 31
reach: depth 32
timeout 1800
aigsmt none
reach: expect fail

[engines]
plain: abc bmc3
snoop: abc scorr; dc2; bmc3
flash: abc scorr; dc2; pdr
reach_commit: abc bmc3 -S 20
reach_abort: abc bmc3 -S 18
reach_snoop: abc bmc3
reach_writeback: abc bmc3 -S 22

[script]
# Drop the other tasks' assertions by cell type and name. A name pattern alone
# also deletes design nets such as abort_point, which then become free inputs.
read_rtlil rbh_cache_formal.il
~isolation: delete t:$check n:isolation_* n:*.isolation_* %u %i
~commit: delete t:$check n:commit_* %i
~abort: delete t:$check n:abort_* n:*.abort_* %u %i
~swmr: delete t:$check n:swmr_* n:*.swmr_* %u %i
~snoop: delete t:$check n:*.snoop_* %i
~flash: delete t:$check n:flash_* %i
~reach_commit: delete t:$check n:reach_commit %i
~reach_abort: delete t:$check n:reach_abort %i
~reach_snoop: delete t:$check n:reach_snoop_data %i
~reach_writeback: delete t:$check n:reach_writeback_data %i
~reach_snoop: delete t:$check n:focus_* %i

[files]
rbh_cache_formal.il
