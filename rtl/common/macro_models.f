// Simulation models of the ASAP7 memory macros (paths from the repository root):
// the two models of the macro bodies, then one module per macro with its name
// and pins.
rtl/common/macro_models/ogv_fakeram7_model.sv
rtl/common/macro_models/ogv_fakeregfile_model.sv
rtl/common/macro_models/fakeram7_128x64.sv
rtl/common/macro_models/fakeram7_2048x39.sv
rtl/common/macro_models/fakeram7_256x256.sv
rtl/common/macro_models/fakeram7_256x32.sv
rtl/common/macro_models/fakeram7_256x34.sv
rtl/common/macro_models/fakeram7_64x21.sv
rtl/common/macro_models/fakeram7_64x25.sv
rtl/common/macro_models/fakeram7_64x256.sv
rtl/common/macro_models/fakeram7_64x28.sv
rtl/common/macro_models/fakeregfile_128x64.sv
rtl/common/macro_models/fakeregfile_32x46.sv
rtl/common/macro_models/fakeregfile_64x64.sv
