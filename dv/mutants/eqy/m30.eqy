# m30: the group count loop of abt_seq runs one group past the window; the
# extra group is written out of range and drives nothing

[gold]
read_slang --top abt_seq gold/rtl/abt_pkg.sv gold/rtl/common/abt_ram_sp.sv gold/rtl/common/abt_sync_fifo.sv gold/rtl/ram_models/fakeram7_2048x39.sv gold/rtl/ram_models/fakeram7_256x256.sv gold/rtl/ram_models/fakeram7_256x32.sv gold/rtl/abt_seq_age.sv gold/rtl/abt_seq.sv
prep -top abt_seq

[gate]
read_slang --top abt_seq gate/rtl/abt_pkg.sv gate/rtl/common/abt_ram_sp.sv gate/rtl/common/abt_sync_fifo.sv gate/rtl/ram_models/fakeram7_2048x39.sv gate/rtl/ram_models/fakeram7_256x256.sv gate/rtl/ram_models/fakeram7_256x32.sv gate/rtl/abt_seq_age.sv gate/rtl/abt_seq.sv
prep -top abt_seq

[strategy sat]
use sat
depth 5
