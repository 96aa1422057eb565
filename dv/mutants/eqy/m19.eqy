# m19: the CRC message loop of abt_parse_trailer runs one index past the
# message; the extra write is out of range and drives nothing

[gold]
read_slang --top abt_parse_trailer gold/rtl/abt_pkg.sv gold/rtl/abt_parse_trailer.sv
prep -top abt_parse_trailer

[gate]
read_slang --top abt_parse_trailer gate/rtl/abt_pkg.sv gate/rtl/abt_parse_trailer.sv
prep -top abt_parse_trailer

[strategy sat]
use sat
depth 5
