[tasks]
bmc
bmc30
cover
pdr

[options]
bmc: mode bmc
bmc: depth 24
bmc30: mode bmc
bmc30: depth 30
cover: mode cover
cover: depth 30
pdr: mode prove
multiclock off

[engines]
bmc: smtbmc bitwuzla
bmc30: smtbmc bitwuzla
cover: smtbmc bitwuzla
pdr: abc pdr

[script]
pdr: read_slang --top abt_bufm_formal -G JoinProperties=1 abt_pkg.sv abt_bufm_pkg.sv abt_sync_fifo.sv abt_ram_sp_formal.sv abt_bufm_data.sv abt_bufm_freelist.sv abt_bufm_write.sv abt_bufm_admit.sv abt_bufm_commit.sv abt_bufm_free_arb.sv abt_bufm_read.sv abt_bufm_read_beat.sv abt_bufm.sv abt_bufm_formal.sv
~pdr: read_slang --top abt_bufm_formal abt_pkg.sv abt_bufm_pkg.sv abt_sync_fifo.sv abt_ram_sp_formal.sv abt_bufm_data.sv abt_bufm_freelist.sv abt_bufm_write.sv abt_bufm_admit.sv abt_bufm_commit.sv abt_bufm_free_arb.sv abt_bufm_read.sv abt_bufm_read_beat.sv abt_bufm.sv abt_bufm_formal.sv
prep -top abt_bufm_formal
pdr: memory_map
pdr: opt -fast

[files]
../../../rtl/abt_pkg.sv
../../../rtl/abt_bufm_pkg.sv
../../../rtl/common/abt_sync_fifo.sv
abt_ram_sp_formal.sv
../../../rtl/abt_bufm_data.sv
../../../rtl/abt_bufm_freelist.sv
../../../rtl/abt_bufm_write.sv
../../../rtl/abt_bufm_admit.sv
../../../rtl/abt_bufm_commit.sv
../../../rtl/abt_bufm_free_arb.sv
../../../rtl/abt_bufm_read.sv
../../../rtl/abt_bufm_read_beat.sv
../../../rtl/abt_bufm.sv
abt_bufm_formal.sv
