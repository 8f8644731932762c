+define+ISZ_ASAP7_MACROS
-F lint.f
../../../syn/macros/fakeram7_256x256.sv
../../../syn/macros/fakeram7_64x256.sv
../../../syn/macros/fakeram7_2048x39.sv
../../../syn/macros/fakeram7_256x32.sv
../../../syn/macros/fakeram7_128x64.sv
../../../syn/macros/fakeregfile_128x64.sv
../../../syn/macros/fakeregfile_64x64.sv
../../../syn/macros/fakeregfile_32x46.sv
