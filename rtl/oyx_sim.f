// Simulation build, run from the repository root
-f rtl/oyx.f

// Macro models
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_32x46.sv
