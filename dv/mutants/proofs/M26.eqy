# Floor clamp compare in the allocator water level search
#
# The default setup proves this row, but it splits the copies of the allocations (o_alloc and
# the adder tree input) and the sums into 626 partitions of mostly one bit, and each one starts
# its own solver run. The merges below prove the same matched nets with the same engine and
# depth in 34 partitions. Merging partitions leaves every matched net compared.

[gold]
read_slang -DSYNTHESIS -f @GOLD_LIST@ --top lat_alloc_level
prep -top lat_alloc_level
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS -f @GATE_LIST@ --top lat_alloc_level
prep -top lat_alloc_level
memory_map
opt_clean

[partition *]
merge alloc_r o_alloc
merge alloc_r u_sum.i_data
merge floor_sum_r o_floor_sum
merge u_sum.o_sum sum

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
