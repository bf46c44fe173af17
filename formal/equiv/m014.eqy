[gold]
read_slang -DSYNTHESIS -F gold/files.f --top yf_context_store -G NUM_LANES=1
prep -flatten -top yf_context_store
memory_map

[gate]
read_slang -DSYNTHESIS -F gate/files.f --top yf_context_store -G NUM_LANES=1
prep -flatten -top yf_context_store
memory_map

[collect *]
join *

# The sat strategy is not used because it proved a flop fed by a equal to one
# fed by !a in this eqy version.
[strategy pdr]
use sby
engine abc pdr
