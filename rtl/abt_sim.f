// Design plus the behavioural models of the memory macros, for simulation only.
-f rtl/abt.f

// macro models
rtl/common/models/abt_regfile_model.sv
rtl/common/models/fakeregfile_64x64.sv
rtl/common/models/fakeregfile_128x64.sv
rtl/common/models/fakeram7_256x34.sv
