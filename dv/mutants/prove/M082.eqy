# The drawn fault turns the parity that ties off the unused window inputs into an OR. The
# net has no load, so both reads drop it and every output is compared without it.
[gold]
@read@
prep -top ery_pair_regs
memory_map
async2sync

[gate]
@read@
prep -top ery_pair_regs
memory_map
async2sync

[strategy sby]
use sby
depth 10
engine abc pdr
