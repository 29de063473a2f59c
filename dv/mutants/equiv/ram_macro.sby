[tasks]
width32
width64

[options]
mode prove

[engines]
abc pdr

[script]
width32: read_slang -D PLS_RAM_MACROS pls_ram_1r1w.sv pls_regfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv pls_ram_macro_fv.sv --top pls_ram_macro_fv -G WIDTH=32
width64: read_slang -D PLS_RAM_MACROS pls_ram_1r1w.sv pls_regfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv pls_ram_macro_fv.sv --top pls_ram_macro_fv -G WIDTH=64
prep -top pls_ram_macro_fv
memory_map

[files]
../../../rtl/pls_ram_1r1w.sv
../../../syn/models/pls_regfile_model.sv
../../../syn/models/fakeregfile_32x46.sv
../../../syn/models/fakeregfile_64x64.sv
../../../syn/models/fakeregfile_128x64.sv
pls_ram_macro_fv.sv
