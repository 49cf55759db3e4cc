+define+BBL_ASAP7_MACROS
dv/unit/common/fakeram7_2048x39.sv
dv/unit/common/fakeregfile_128x64.sv
dv/unit/common/fakeregfile_64x64.sv
dv/unit/common/fakeregfile_32x46.sv
