[tasks]
prove

[options]
prove: mode prove
depth 8
multiclock on

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS dbk_clock_gate.sv fv_clock_gate.sv --top fv_clock_gate
prep -top fv_clock_gate

[files]
../../../../rtl/common/dbk_clock_gate.sv
fv_clock_gate.sv
