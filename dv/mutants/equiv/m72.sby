[tasks]
prove

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I . pn_mtrk.v pn_mtrk_mutant.v m72.sv --top m72_miter
prep -top m72_miter
async2sync

[files]
rtl/pn_mtrk.v
rtl/pn_mdp_params.vh
build/mutants/M72/equiv/pn_mtrk_mutant.v
dv/mutants/equiv/m72.sv
