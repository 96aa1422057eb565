# m20: borrow0_q of abt_tbase_accum resets to 1. Its first value after reset
# reaches borrow1_q and change1_q for one clock, and they are reported only
# for the measurement of a load, which is still in the reset pipeline then.
# The registers of that path are left unmatched so that the proof covers
# the path as a whole.

[gold]
read_slang --top abt_tbase_accum gold/rtl/abt_pkg.sv gold/rtl/abt_tbase_accum.sv
prep -top abt_tbase_accum

[gate]
read_slang --top abt_tbase_accum gate/rtl/abt_pkg.sv gate/rtl/abt_tbase_accum.sv
prep -top abt_tbase_accum

[match abt_tbase_accum]
gold-nomatch borrow0_q
gate-nomatch borrow0_q
gold-nomatch borrow1_q
gate-nomatch borrow1_q
gold-nomatch change1_q
gate-nomatch change1_q
gold-nomatch diff1
gate-nomatch diff1
gold-nomatch diff2
gate-nomatch diff2
gold-nomatch adjust1_q
gate-nomatch adjust1_q
gold-nomatch adjust2_q
gate-nomatch adjust2_q

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
