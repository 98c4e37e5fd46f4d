# Descriptor queue and completion-entry reservation of oyx_regs

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 48

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS oyx_pkg.sv oyx_fifo.sv oyx_ram_1r1w_free.sv oyx_regs_desc.sv oyx_regs.sv oyx_regs_fv.sv --top oyx_regs_fv
prep -top oyx_regs_fv
async2sync
dffunmap
setundef -undriven -anyseq

[files]
../../rtl/oyx_assert.svh
../../rtl/oyx_pkg.sv
../../rtl/oyx_fifo.sv
../../rtl/oyx_regs_desc.sv
../../rtl/oyx_regs.sv
oyx_ram_1r1w_free.sv
oyx_regs_fv.sv
