# Increment compare in the ivr allocator front, greater-or-equal
#
# When the price one P-state up equals the price now, both compares give an increment of 0, so
# the change is combinationally equivalent. It sits between matched registers, so one step of SAT
# induction proves each partition and no sequential engine is needed.
#
# The submodules do not see the change and are read as black boxes. eqy proves their inputs equal
# and takes their outputs as shared inputs. The default split gives 462 partitions, mostly one
# bit each. The merges below put the candidate and increment registers in one partition and the
# run control, totals and P-states in another, which leaves 322 solver runs. Do not merge the
# price or increment nets as well, because the SAT solver of Yosys takes longer on one large miter
# than on its bits one at a time. Merging partitions leaves every matched net compared.

[gold]
read_slang -DSYNTHESIS -f @GOLD_LIST@ --top lat_alloc_ivr --blackboxed-module lat_alloc_level --blackboxed-module lat_alloc_ptab --blackboxed-module lat_alloc_quant --blackboxed-module lat_alloc_sum --blackboxed-module lat_alloc_publish
prep -top lat_alloc_ivr
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS -f @GATE_LIST@ --top lat_alloc_ivr --blackboxed-module lat_alloc_level --blackboxed-module lat_alloc_ptab --blackboxed-module lat_alloc_quant --blackboxed-module lat_alloc_sum --blackboxed-module lat_alloc_publish
prep -top lat_alloc_ivr
memory_map
opt_clean

[partition *]
merge cand_r,inc_r
merge budget_r,cnt_r,effective_r,floor_limit_nxt,floor_limit_r,floor_sum_r,handover,phase_r,present_r,ptr_r,run_ptr_r,start,total_r,pstate_r

[strategy sat]
use sat
depth 1
