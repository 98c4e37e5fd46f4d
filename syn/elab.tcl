# Elaboration checks, run from the repository root by make elab

set out $::env(ELAB_DIR)
set defines [expr {$::env(ELAB_RX16) eq "1" ? "-D OYX_RX16" : ""}]

yosys read_slang -f rtl/oyx_sim.f {*}$defines --top oyx_top \
  --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_128x64 \
  --blackboxed-module fakeregfile_32x46
yosys hierarchy -check -top oyx_top
yosys proc
yosys flatten

# Keep the netlist before clean-up for the undriven-variable scan
yosys write_rtlil $out/oyx_top.il
yosys opt_clean

# Loops, conflicting drivers, undriven wires and latches
yosys check -assert -nolatches

# Count cells
yosys tee -q -o $out/stat.txt stat -width
