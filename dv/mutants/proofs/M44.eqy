# Increment register reset value in the ivr allocator front
#
# The increments are loaded in the first cycle of the total phase, and the promotion reads them
# only after the hand-over at the end of that phase, so their reset value is never read. The
# increments, the front phase and counter and the phase of the publish stage are left unmatched,
# so that PDR can find the invariant that the increments agree whenever the publish stage is
# past its front phase. The publish stage and the promotion read the increments and stay in the
# proof.
#
# The default setup would cut the 64-core allocator into tens of thousands of fragments, so the
# submodules that do not read the changed register are read as black boxes. eqy proves their
# inputs equal and takes their outputs as shared inputs, and every matched signal is proved in
# one partition (group *) with PDR. sim cannot run with black boxes, so every flop starts at its
# reset value in the shipped allocator instead (0, set with setundef -init, and 1 for the check
# flag of the publish stage), and reset stays a free input. With defined initial values
# x-propagation is not needed (xprop off).

[gold]
read_slang -DSYNTHESIS -f @GOLD_LIST@ --top lat_alloc_ivr --blackboxed-module lat_alloc_level --blackboxed-module lat_alloc_ptab --blackboxed-module lat_alloc_quant --blackboxed-module lat_alloc_sum
prep -top lat_alloc_ivr
memory_map
opt_clean
setattr -set init 1'b1 w:u_publish.check_ok_r
setundef -zero -init

[gate]
read_slang -DSYNTHESIS -f @GATE_LIST@ --top lat_alloc_ivr --blackboxed-module lat_alloc_level --blackboxed-module lat_alloc_ptab --blackboxed-module lat_alloc_quant --blackboxed-module lat_alloc_sum
prep -top lat_alloc_ivr
memory_map
opt_clean
setattr -set init 1'b1 w:u_publish.check_ok_r
setundef -zero -init

[match *]
gold-nomatch phase_r
gold-nomatch cnt_r
gold-nomatch inc_r
gold-nomatch u_publish.phase_r

[collect *]
group *

[strategy sby]
use sby
depth 4
xprop off
engine abc pdr
