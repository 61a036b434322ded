[tasks]
prove default
loose

[options]
prove: mode prove
prove: depth 4
loose: mode bmc
loose: depth 8
multiclock off

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS -Igold gold/mtm_pkg.sv gold/mtm_egress_pkg.sv gold/mtm_egress_ring.sv gate/mtm_egress_ring.sv m52_miter.sv --top mtm_m52_miter
loose: read_slang -DSYNTHESIS -DMTM_MITER_LOOSE -Igold gold/mtm_pkg.sv gold/mtm_egress_pkg.sv gold/mtm_egress_ring.sv gate/mtm_egress_ring.sv m52_miter.sv --top mtm_m52_miter
prep -top mtm_m52_miter

[files]
gold
gate
m52_miter.sv
