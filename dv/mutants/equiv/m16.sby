[tasks]
prove

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -I . pn_trn.v pn_trn_mutant.v m16.sv --top m16_miter
prep -top m16_miter
async2sync

[files]
rtl/pn_trn.v
rtl/pn_params.vh
build/mutants/M16/equiv/pn_trn_mutant.v
dv/mutants/equiv/m16.sv
