# m25: max_new_q of abt_hold_admit resets to 1. It is read only while
# max_valid_q is set, and the clock that first sets max_valid_q also sets
# max_new_q, or a step in that clock clears it, in gold and gate alike. Both
# flags are left unmatched so that one partition holds them.

[gold]
read_slang --top abt_hold_admit gold/rtl/abt_pkg.sv gold/rtl/common/abt_sync_fifo.sv gold/rtl/abt_hold_add.sv gold/rtl/abt_hold_cmp.sv gold/rtl/abt_hold_admit.sv
prep -top abt_hold_admit

[gate]
read_slang --top abt_hold_admit gate/rtl/abt_pkg.sv gate/rtl/common/abt_sync_fifo.sv gate/rtl/abt_hold_add.sv gate/rtl/abt_hold_cmp.sv gate/rtl/abt_hold_admit.sv
prep -top abt_hold_admit

[match abt_hold_admit]
gold-nomatch max_new_q
gate-nomatch max_new_q
gold-nomatch max_valid_q
gate-nomatch max_valid_q

# The partitions that hold the unmatched registers are pinned to sby, with
# PDR for an unbounded proof.
[strategy sat]
use sat
depth 5

[strategy sby]
use sby
pin abt_hold_admit.above_max
pin abt_hold_admit.calc_boundary_q
pin abt_hold_admit.calc_busy_q
pin abt_hold_admit.calc_count_q
pin abt_hold_admit.calc_target_q
pin abt_hold_admit.floor_q.0
pin abt_hold_admit.floor_q.100
pin abt_hold_admit.floor_q.160
pin abt_hold_admit.floor_q.161
pin abt_hold_admit.record_q.0
pin abt_hold_admit.record_q.100
pin abt_hold_admit.record_q.160
pin abt_hold_admit.record_q.240
pin abt_hold_admit.record_q.241
pin abt_hold_admit.record_q.242
pin abt_hold_admit.record_q.322
pin abt_hold_admit.record_q.402
pin abt_hold_admit.record_q.482
pin abt_hold_admit.record_q.483
depth 10
engine abc pdr
