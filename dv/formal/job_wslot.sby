# W slot allocation of oyx_job against an abstract fold

[tasks]
prove
cover
prove_irc16 irc16
cover_irc16 irc16

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24
prove_irc16: mode prove
prove_irc16: depth 1
cover_irc16: mode cover
cover_irc16: depth 24

[engines]
smtbmc yices

[script]
~irc16: read_slang -DSYNTHESIS oyx_pkg.sv oyx_job_wslot.sv oyx_job_wslot_fv.sv --top oyx_job_wslot_fv
irc16: read_slang -DSYNTHESIS -DOYX_RX16 -DOYX_IRC16 oyx_pkg.sv oyx_job_wslot.sv oyx_job_wslot_fv.sv --top oyx_job_wslot_fv
prep -top oyx_job_wslot_fv
async2sync
dffunmap

[files]
../../rtl/oyx_assert.svh
../../rtl/oyx_pkg.sv
../../rtl/oyx_job_wslot.sv
oyx_job_wslot_fv.sv
