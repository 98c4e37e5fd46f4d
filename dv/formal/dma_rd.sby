# Outstanding read bursts and destination credits of oyx_dma_rd

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS oyx_pkg.sv oyx_dma_pkg.sv oyx_fifo.sv oyx_dma_rd.sv oyx_dma_rd_fv.sv --top oyx_dma_rd_fv
prep -top oyx_dma_rd_fv
async2sync
dffunmap

[files]
../../rtl/oyx_assert.svh
../../rtl/oyx_pkg.sv
../../rtl/oyx_dma_pkg.sv
../../rtl/oyx_fifo.sv
../../rtl/oyx_dma_rd.sv
oyx_dma_rd_fv.sv
