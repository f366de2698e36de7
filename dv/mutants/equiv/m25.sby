[tasks]
prove

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -I . pn_trn.v trn_env.sv m25.sv --top trn_env
prep -top trn_env
async2sync

[files]
rtl/pn_trn.v
rtl/pn_params.vh
dv/mutants/equiv/trn_env.sv
dv/mutants/equiv/m25.sv
