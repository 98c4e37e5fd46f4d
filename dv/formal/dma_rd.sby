# Read bursts and credits of oyx_dma_rd

[tasks]
outstanding
idle
credits
cover

[options]
outstanding: mode prove
outstanding: depth 1
idle: mode prove
idle: depth 1
credits: mode prove
credits: depth 1
cover: mode cover
cover: depth 24

[engines]
outstanding: smtbmc yices
idle: smtbmc bitwuzla
credits: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
outstanding: read_slang -DSYNTHESIS -DOYX_FV_OUTSTANDING oyx_pkg.sv oyx_dma_pkg.sv oyx_fifo.sv oyx_dma_pending.sv oyx_dma_rd.sv oyx_dma_rd_fv.sv --top oyx_dma_rd_fv
idle: read_slang -DSYNTHESIS -DOYX_FV_OUTSTANDING -DOYX_FV_IDLE oyx_pkg.sv oyx_dma_pkg.sv oyx_fifo.sv oyx_dma_pending.sv oyx_dma_rd.sv oyx_dma_rd_fv.sv --top oyx_dma_rd_fv
credits: read_slang -DSYNTHESIS -DOYX_FV_OUTSTANDING -DOYX_FV_CREDITS oyx_pkg.sv oyx_dma_pkg.sv oyx_fifo.sv oyx_dma_pending.sv oyx_dma_rd.sv oyx_dma_rd_fv.sv --top oyx_dma_rd_fv
cover: read_slang -DSYNTHESIS oyx_pkg.sv oyx_dma_pkg.sv oyx_fifo.sv oyx_dma_pending.sv oyx_dma_rd.sv oyx_dma_rd_fv.sv --top oyx_dma_rd_fv
prep -top oyx_dma_rd_fv
async2sync
dffunmap

[files]
../../rtl/oyx_assert.svh
../../rtl/oyx_pkg.sv
../../rtl/oyx_dma_pkg.sv
../../rtl/oyx_fifo.sv
../../rtl/oyx_dma_pending.sv
../../rtl/oyx_dma_rd.sv
oyx_dma_rd_fv.sv
