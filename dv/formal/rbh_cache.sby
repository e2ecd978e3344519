[tasks]
isolation
commit
abort
swmr
snoop
reach_commit reach
reach_abort reach
reach_snoop reach
reach_writeback reach

[options]
mode bmc
depth 30
timeout 600
aigsmt none
reach: expect fail

[engines]
abc bmc3

[script]
read_rtlil rbh_cache_formal.il
~isolation: delete n:isolation_*
~commit: delete n:commit_*
~abort: delete n:abort_* n:*.abort_*
~swmr: delete n:swmr_* n:*.swmr_*
~snoop: delete n:*.snoop_*
~reach_commit: delete n:reach_commit
~reach_abort: delete n:reach_abort
~reach_snoop: delete n:reach_snoop_data
~reach_writeback: delete n:reach_writeback_data

[files]
rbh_cache_formal.il
