# Increment compare in the ivr allocator front, greater-or-equal
#
# When the price one P-state up equals the price now, both compares give an increment of 0, so
# the change is combinationally equivalent.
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

[collect *]
group *

[strategy sby]
use sby
depth 4
xprop off
engine abc pdr
