# m08: start_ready_q of abt_egate_tx resets to 1. In reset the ready FIFO
# is empty, so no frame can start, and the first clock after reset loads 0
# because the closing beat is still pending. The flag and the fill level of
# the ready FIFO are left unmatched so that one partition holds both.

[gold]
read_slang --top abt_egate_tx gold/rtl/abt_pkg.sv gold/rtl/common/abt_sync_fifo.sv gold/rtl/abt_egate_pkg.sv gold/rtl/abt_egate_tx.sv
prep -top abt_egate_tx

[gate]
read_slang --top abt_egate_tx gate/rtl/abt_pkg.sv gate/rtl/common/abt_sync_fifo.sv gate/rtl/abt_egate_pkg.sv gate/rtl/abt_egate_tx.sv
prep -top abt_egate_tx

[match abt_egate_tx]
gold-nomatch start_ready_q
gate-nomatch start_ready_q
gold-nomatch u_ready_fifo.count_q
gate-nomatch u_ready_fifo.count_q
gold-nomatch u_ready_fifo.out_valid
gate-nomatch u_ready_fifo.out_valid
gold-nomatch ready_out_valid
gate-nomatch ready_out_valid
gold-nomatch u_ready_fifo.count
gate-nomatch u_ready_fifo.count
gold-nomatch ready_count
gate-nomatch ready_count

# The partitions that hold the unmatched registers are pinned to sby, with
# PDR for an unbounded proof.
[strategy sat]
use sat
depth 5

[strategy sby]
use sby
pin abt_egate_tx.start
pin abt_egate_tx.u_ready_fifo.in_ready
pin abt_egate_tx.u_ready_fifo.pop
depth 10
engine abc pdr
