# Write bursts and the write buffer of oyx_dma_wr

[tasks]
outstanding
idle
buffer
cover

[options]
outstanding: mode prove
outstanding: depth 1
idle: mode prove
idle: depth 1
buffer: mode prove
buffer: depth 1
cover: mode cover
cover: depth 24

[engines]
outstanding: smtbmc yices
idle: smtbmc bitwuzla
buffer: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
outstanding: read_slang -DSYNTHESIS -DOYX_FV_OUTSTANDING oyx_pkg.sv oyx_dma_pkg.sv oyx_fifo.sv oyx_ram_1r1w_free.sv oyx_dma_pending.sv oyx_dma_wr.sv oyx_dma_wr_fv.sv --top oyx_dma_wr_fv
idle: read_slang -DSYNTHESIS -DOYX_FV_OUTSTANDING -DOYX_FV_IDLE -DOYX_FV_BUFFER oyx_pkg.sv oyx_dma_pkg.sv oyx_fifo.sv oyx_ram_1r1w_free.sv oyx_dma_pending.sv oyx_dma_wr.sv oyx_dma_wr_fv.sv --top oyx_dma_wr_fv
buffer: read_slang -DSYNTHESIS -DOYX_FV_OUTSTANDING -DOYX_FV_BUFFER oyx_pkg.sv oyx_dma_pkg.sv oyx_fifo.sv oyx_ram_1r1w_free.sv oyx_dma_pending.sv oyx_dma_wr.sv oyx_dma_wr_fv.sv --top oyx_dma_wr_fv
cover: read_slang -DSYNTHESIS oyx_pkg.sv oyx_dma_pkg.sv oyx_fifo.sv oyx_ram_1r1w_free.sv oyx_dma_pending.sv oyx_dma_wr.sv oyx_dma_wr_fv.sv --top oyx_dma_wr_fv
prep -top oyx_dma_wr_fv
async2sync
dffunmap
setundef -undriven -anyseq

[files]
../../rtl/oyx_assert.svh
../../rtl/oyx_pkg.sv
../../rtl/oyx_dma_pkg.sv
../../rtl/oyx_fifo.sv
oyx_ram_1r1w_free.sv
../../rtl/oyx_dma_pending.sv
../../rtl/oyx_dma_wr.sv
oyx_dma_wr_fv.sv
