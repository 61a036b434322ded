[tasks]
prove default
loose

[options]
prove: mode prove
prove: depth 8
loose: mode bmc
loose: depth 12
multiclock off

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS -Igold gold/mtm_pkg.sv gold/mtm_gate_pkg.sv gold/mtm_gate_guard.sv gate/mtm_gate_guard.sv m31_miter.sv --top mtm_m31_miter
loose: read_slang -DSYNTHESIS -DMTM_MITER_LOOSE -Igold gold/mtm_pkg.sv gold/mtm_gate_pkg.sv gold/mtm_gate_guard.sv gate/mtm_gate_guard.sv m31_miter.sv --top mtm_m31_miter
prep -top mtm_m31_miter

[files]
gold
gate
m31_miter.sv
