# Hand-over counter reset value in the ivr allocator front
#
# The counter is read only in the total phase, and the level phase clears it on the way there,
# so its reset value is overwritten before it is read. The phase and the counter are left
# unmatched, so that PDR can find the invariant that the two counters agree whenever the phase
# is the total phase.
#
# The default setup would cut the 64-core allocator into tens of thousands of fragments, so the
# submodules that do not read the changed register are read as black boxes. eqy proves their
# inputs equal and takes their outputs as shared inputs, and every matched signal is proved in
# one partition (group *) with PDR. sim cannot run with black boxes, so every flop starts at 0
# in both designs instead (setundef -init), which is the reset state of the shipped allocator,
# and reset stays a free input. With defined initial values x-propagation is not needed (xprop off).

[gold]
read_slang -DSYNTHESIS -f @GOLD_LIST@ --top lat_alloc_ivr --blackboxed-module lat_alloc_level --blackboxed-module lat_alloc_ptab --blackboxed-module lat_alloc_quant --blackboxed-module lat_alloc_sum --blackboxed-module lat_alloc_publish
prep -top lat_alloc_ivr
memory_map
opt_clean
setundef -zero -init

[gate]
read_slang -DSYNTHESIS -f @GATE_LIST@ --top lat_alloc_ivr --blackboxed-module lat_alloc_level --blackboxed-module lat_alloc_ptab --blackboxed-module lat_alloc_quant --blackboxed-module lat_alloc_sum --blackboxed-module lat_alloc_publish
prep -top lat_alloc_ivr
memory_map
opt_clean
setundef -zero -init

[match *]
gold-nomatch phase_r
gold-nomatch cnt_r

[collect *]
group *

[strategy sby]
use sby
depth 4
xprop off
engine abc pdr
