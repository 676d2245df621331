# The drawn fault keeps a record that arrives from the RAM on a clock on which an overwrite
# pops an empty read-ahead. That clock never comes: with nothing read ahead and a full ring of
# two or more records a fetch is wanted, a wanted fetch goes before the ring writer, and so no
# overwrite happens. The ring is reduced to 16 records, which keeps that argument.
#
# The read-ahead count, the unread count and the fetch flag start from their reset values and
# are proved in one partition with the window response, so that the count is bounded as in the
# design. The nets between them and the drawn line are left unmatched, because a free cut there
# would allow a fetch, an overwrite or a removal that the design never combines.
@reduce SoeDepth 4096 16

[gold]
@read@
prep -top ery_soe
memory_map
setattr -set init 3'b000 w:ahead_count_q
setattr -set init 5'b00000 w:unread_q
setattr -set init 1'b0 w:fetch_inflight_q
async2sync

[gate]
@read@
prep -top ery_soe
memory_map
setattr -set init 3'b000 w:ahead_count_q
setattr -set init 5'b00000 w:unread_q
setattr -set init 1'b0 w:fetch_inflight_q
async2sync

[match *]
gold-nomatch arrive_keep
gate-nomatch arrive_keep
gold-nomatch ahead_pop
gate-nomatch ahead_pop
gold-nomatch ahead_base
gate-nomatch ahead_base
gold-nomatch overwrite
gate-nomatch overwrite
gold-nomatch ring_write
gate-nomatch ring_write
gold-nomatch ring_full
gate-nomatch ring_full
gold-nomatch fetch_issue
gate-nomatch fetch_issue
gold-nomatch fetch_wanted
gate-nomatch fetch_wanted
gold-nomatch fetched
gate-nomatch fetched
gold-nomatch remove
gate-nomatch remove
gold-nomatch access
gate-nomatch access
gold-nomatch lo_wait
gate-nomatch lo_wait
gold-nomatch u_ring.re_i
gate-nomatch u_ring.re_i
gold-nomatch u_ring.*we_i
gate-nomatch u_ring.*we_i
gold-nomatch u_ring.*req_i
gate-nomatch u_ring.*req_i
gold-nomatch u_ring.*array_we
gate-nomatch u_ring.*array_we
gold-nomatch u_ring.*array_req
gate-nomatch u_ring.*array_req

# wide buses in one partition each, to keep the count of partitions near 200
[collect *]
group ahead_count_q,ahead_q,win_rsp_o,unread_q,unread_d,fetch_inflight_q
group u_ring.*
group source_record
group marker_record
group oldest
group mt_rdata_o
group reg_rdata
group bank_*
group slot_of
group reset_causes

[strategy sby]
use sby
depth 10
engine abc pdr
