# Increment register reset value in the ivr allocator front
#
# The increments are loaded together with the candidate mask in the first cycle of the total
# phase, and the candidate mask resets to 0. The promotion masks every increment with its
# candidate bit, so the masked increments (masked) are equal in both designs from reset on,
# although the increment registers differ until the first load.
#
# Only the increment and candidate registers are left unmatched, together with the promotion
# ports that alias them, so they are pulled as state into the two partitions that read them.
# The masked increments are proved by k-induction, which closes after one step because a reset,
# a load and a hold each keep them equal. The rotated candidate mask is proved with PDR, because
# induction on the rotated value would have to show that the rotation is one-to-one, and the SAT
# solver had not done so after two minutes. The rotated increments and the prefix sums are large,
# and PDR proves them faster than SAT induction. The prefix sums take about 20 CPU seconds with
# PDR in one partition, against 55 with SAT in one partition and 450 split. Every other partition
# lies between matched nets and is proved by one step of SAT induction, as in M45.
#
# The submodules that do not read the changed register are read as black boxes. eqy proves their
# inputs equal and takes their outputs as shared inputs. sim cannot run with black boxes, so every
# flop starts at its reset value in its own design (the gate increments at all ones, flops without
# a reset at 0), and reset stays a free input. Keep x-propagation on in the sequential
# strategies. Without it the miter reads an undefined bit as a free value, which leaves the
# induction hypothesis empty.
#
# The merges put the aliases of each bus into one partition, which leaves 465 solver runs. Do not
# merge the price or increment nets of the front, because the SAT solver takes longer on one
# large miter than on its bits one at a time. Merging partitions leaves every matched net
# compared.

[gold]
read_slang -DSYNTHESIS -f @GOLD_LIST@ --top lat_alloc_ivr --blackboxed-module lat_alloc_level --blackboxed-module lat_alloc_ptab --blackboxed-module lat_alloc_quant --blackboxed-module lat_alloc_sum
prep -top lat_alloc_ivr
memory_map
opt_clean
setundef -zero -init

[gate]
read_slang -DSYNTHESIS -f @GATE_LIST@ --top lat_alloc_ivr --blackboxed-module lat_alloc_level --blackboxed-module lat_alloc_ptab --blackboxed-module lat_alloc_quant --blackboxed-module lat_alloc_sum
prep -top lat_alloc_ivr
memory_map
opt_clean
setundef -one -init c:$driver$inc_r*
setundef -zero -init

[match *]
gold-nomatch inc_r
gold-nomatch cand_r
gold-nomatch u_publish.i_inc
gold-nomatch u_publish.i_cand
gold-nomatch u_publish.u_promote.i_inc
gold-nomatch u_publish.u_promote.i_cand

[partition lat_alloc_ivr]
merge o_target,u_publish.o_target,u_publish.out_target_r,u_publish.i_manual_target
merge check_pstate,u_publish.o_check_pstate,u_publish.target_r,u_publish.promote,u_publish.u_promote.o_promote,u_publish.u_promote.promote_r
merge pstate_r,u_publish.i_pstate
merge present_r,u_publish.i_present
merge u_publish.u_promote.masked u_publish.u_promote.masked
merge u_publish.u_promote.fits u_publish.u_promote.fits
merge u_publish.u_promote.acc_r u_publish.u_promote.acc_r
merge total_r,u_publish.i_total,effective_r,u_publish.i_effective,u_publish.remain
merge floor_sum_r,u_publish.i_floor_sum,o_floor_sum,u_publish.o_floor_sum,u_publish.out_floor_sum_r
merge price_sum,u_publish.i_check_total
merge run_ptr_r,u_publish.i_ptr,u_publish.u_promote.i_ptr

[strategy sat]
use sat
depth 1
noapply lat_alloc_ivr.u_publish.u_promote.acc_r
noapply lat_alloc_ivr.u_publish.u_promote.cand_rotated
noapply lat_alloc_ivr.u_publish.u_promote.masked
noapply lat_alloc_ivr.u_publish.u_promote.rotated

[strategy kind]
use sby
depth 2
engine smtbmc yices
apply lat_alloc_ivr.u_publish.u_promote.masked

[strategy pdr]
use sby
depth 2
engine abc pdr
apply lat_alloc_ivr.u_publish.u_promote.acc_r
apply lat_alloc_ivr.u_publish.u_promote.cand_rotated
apply lat_alloc_ivr.u_publish.u_promote.rotated
