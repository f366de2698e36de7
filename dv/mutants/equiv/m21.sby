[tasks]
prove

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -I . pn_trn.v trn_env.sv m21.sv --top trn_env
prep -top trn_env
async2sync

[files]
rtl/pn_trn.v
rtl/pn_params.vh
dv/mutants/equiv/trn_env.sv
dv/mutants/equiv/m21.sv
