# synchronizer inputs of ery_diag_port after synthesis to gates, each fed by a flop or a reset
# synchronizer

read_slang --keep-hierarchy -D SYNTHESIS -f rtl/ery_top.f --top ery_diag_port
hierarchy -top ery_diag_port
setattr -mod -set keep_hierarchy 1 ery_sync_bit* ery_rst_sync*
synth -top ery_diag_port -flatten

# drivers of the first stages
select -set syncs t:ery_sync_bit*
select -set inputs @syncs %ci1:+[d_i] @syncs %d
select -set drivers @inputs %ci1 @inputs %d
select -set logic @drivers t:$_*DFF* t:ery_rst_sync* %u %d

select -assert-min 1 @syncs
select -count @syncs
select -list @logic %co1 @logic %d
select -assert-none @logic
