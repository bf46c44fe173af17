# The mutant changes only the reset value of mark_prev_r, so that flop, the
# mark synchronizer and mark_enable_r are left unmatched and start from their
# reset values. Every matched flop stays a free cut point, equal on both sides.
# Every partition is proved by PDR. The partition of those flops is not
# k-inductive, because the two copies of mark_enable_r may differ in an
# unreachable state, and PDR starts from their reset values.
[gold]
read_slang -DSYNTHESIS -F gold/files.f --top yf_timebase
prep -flatten -top yf_timebase
setattr -set init 1'0 w:mark_prev_r w:mark_enable_r w:u_mark_sync.meta_r w:u_mark_sync.sync_r

[gate]
read_slang -DSYNTHESIS -F gate/files.f --top yf_timebase
prep -flatten -top yf_timebase
setattr -set init 1'1 w:mark_prev_r
setattr -set init 1'0 w:mark_enable_r w:u_mark_sync.meta_r w:u_mark_sync.sync_r

[match *]
gold-nomatch mark_prev_r
gold-nomatch mark_enable_r
gold-nomatch mark_sync
gold-nomatch u_mark_sync.*

[collect *]
join *

# The sat strategy is not used because it proved a flop fed by a equal to one
# fed by !a in this eqy version.
[strategy pdr]
use sby
engine abc pdr
