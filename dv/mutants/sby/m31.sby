[options]
mode prove
depth 8
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -Igold gold/mtm_pkg.sv gold/mtm_gate_pkg.sv gold/mtm_gate_guard.sv gate/mtm_gate_guard.sv m31_miter.sv --top mtm_m31_miter
prep -top mtm_m31_miter

[files]
gold
gate
m31_miter.sv
