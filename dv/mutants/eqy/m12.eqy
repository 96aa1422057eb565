# m12: release_q1 of abt_parse also loads in clocks that take no new beat.
# It is read only by the load of release_q2, in the clock after a taken
# beat, and that clock's value is the taken beat in gold and gate alike.
# The register and its valid flag are left unmatched so that one partition
# holds both. The Ethernet variant is proved; the radio variant differs only
# in when a beat is taken.

[gold]
read_slang --top abt_parse gold/rtl/abt_pkg.sv gold/rtl/common/abt_ram_sp.sv gold/rtl/common/abt_sync_fifo.sv gold/rtl/ram_models/fakeram7_2048x39.sv gold/rtl/ram_models/fakeram7_256x256.sv gold/rtl/ram_models/fakeram7_256x32.sv gold/rtl/abt_parse_cam.sv gold/rtl/abt_parse_attr.sv gold/rtl/abt_parse_trailer.sv gold/rtl/abt_parse.sv
prep -top abt_parse

[gate]
read_slang --top abt_parse gate/rtl/abt_pkg.sv gate/rtl/common/abt_ram_sp.sv gate/rtl/common/abt_sync_fifo.sv gate/rtl/ram_models/fakeram7_2048x39.sv gate/rtl/ram_models/fakeram7_256x256.sv gate/rtl/ram_models/fakeram7_256x32.sv gate/rtl/abt_parse_cam.sv gate/rtl/abt_parse_attr.sv gate/rtl/abt_parse_trailer.sv gate/rtl/abt_parse.sv
prep -top abt_parse

[match abt_parse]
gold-nomatch release_q1
gate-nomatch release_q1
gold-nomatch release_valid_q1
gate-nomatch release_valid_q1

# The partitions that hold the unmatched registers are pinned to sby, with
# PDR for an unbounded proof.
[strategy sat]
use sat
depth 5

[strategy sby]
use sby
pin abt_parse.release_q2.0
pin abt_parse.release_q2.1
pin abt_parse.release_q2.2
pin abt_parse.release_q2
pin abt_parse.release_valid_q2
depth 10
engine abc pdr
