# Elaboration checks, run from the repository root by make elab

read_slang -f rtl/oyx_sim.f --top oyx_top --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_32x46
hierarchy -check -top oyx_top
proc
flatten

# Keep the netlist before clean-up for the undriven-variable scan
write_rtlil build/elab/oyx_top.il
opt_clean

# Loops, conflicting drivers, undriven wires and latches
check -assert -nolatches

# Count cells
tee -q -o build/elab/stat.txt stat -width
