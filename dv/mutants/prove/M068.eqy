# The drawn fault resets the known-type flag to 1. The verdict reads the flag only while the
# CRC flag is set, and the CRC flag is set only on a beat after the header, which writes the
# flag in both designs. While the two flags differ the beat count is 0 and the CRC flag is
# clear, which holds from reset and on every clock.
#
# Both flags are left unmatched. The beat count stays matched, and its logic is amended into
# the verdict partition so that the count is bounded there as in the design. The flags, the
# count and the CRC register start from their reset values. The CRC register partition is
# proved by k-induction, because abc pdr did not finish on it.
[gold]
@read@
prep -top ery_safety_rx
memory_map
setattr -set init 1'b0 w:known_q w:crc_ok_q
setattr -set init 3'b000 w:count_q
setattr -set init 32'h0 w:crc_q
async2sync

[gate]
@read@
prep -top ery_safety_rx
memory_map
setattr -set init 1'b1 w:known_q
setattr -set init 1'b0 w:crc_ok_q
setattr -set init 3'b000 w:count_q
setattr -set init 32'h0 w:crc_q
async2sync

[match *]
gold-nomatch known_q
gate-nomatch known_q
gold-nomatch crc_ok_q
gate-nomatch crc_ok_q

[partition *]
amend count_q reason_o

[strategy crc]
use sby
apply ery_safety_rx.crc_q
depth 3
engine smtbmc bitwuzla

[strategy sby]
use sby
depth 10
engine abc pdr
