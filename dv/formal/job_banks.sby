# Filter bank ownership and pair handoff of oyx_job_banks

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS oyx_pkg.sv oyx_fifo.sv oyx_job_banks.sv oyx_job_banks_fv.sv --top oyx_job_banks_fv
prep -top oyx_job_banks_fv
async2sync
dffunmap

[files]
../../rtl/oyx_assert.svh
../../rtl/oyx_pkg.sv
../../rtl/oyx_fifo.sv
../../rtl/oyx_job_banks.sv
oyx_job_banks_fv.sv
