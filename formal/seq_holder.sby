[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 20

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_slang pls_pkg.sv pls_fifo.sv pls_quiesce_seq.sv pls_seq_fv.sv --top pls_seq_fv -G NUM_SOCKETS=2
prep -top pls_seq_fv

[files]
../rtl/pls_pkg.sv
../rtl/pls_fifo.sv
../rtl/pls_quiesce_seq.sv
pls_seq_fv.sv
