[tasks]
words_bmc words bmc
value_bmc value bmc
order_bmc order bmc
banks_pdr banks pdr
segs_bmc segs bmc
grant_bmc grant bmc
reach cover

[options]
bmc: mode bmc
words: depth 11
value: depth 12
order: depth 12
segs: depth 16
grant: depth 24
pdr: mode prove
cover: mode cover
cover: depth 26
multiclock off
vcd_sim on

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla
pdr: abc pdr

[script]
words: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=6'b000001 -G Threshold=0 -f files.f --top mtm_formal_core
value: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=6'b010000 -G Threshold=0 -f files.f --top mtm_formal_core
order: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=6'b000010 -G Threshold=0 -f files.f --top mtm_formal_core
banks: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=6'b000100 -G Threshold=0 -f files.f --top mtm_formal_core
segs: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=6'b100000 -G Threshold=0 -f files.f --top mtm_formal_core
reach: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=6'b000000 -G Threshold=0 -G GrantBound=8 -f files.f --top mtm_formal_core
grant: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=6'b001000 -G Threshold=0 -G GrantBound=17 -f files.f --top mtm_formal_core
prep -top mtm_formal_core

[files]
rtl/mtm_pkg.sv ../../rtl/mtm_pkg.sv
rtl/mtm_sram_sp.sv ../../rtl/mtm_sram_sp.sv
rtl/mtm_sram_2p.sv ../../rtl/mtm_sram_2p.sv
rtl/mtm_reserve_age.sv ../../rtl/mtm_reserve_age.sv
rtl/mtm_reserve_arb.sv ../../rtl/mtm_reserve_arb.sv
rtl/mtm_reserve_sched.sv ../../rtl/mtm_reserve_sched.sv
rtl/mtm_reserve_be.sv ../../rtl/mtm_reserve_be.sv
rtl/mtm_reserve.sv ../../rtl/mtm_reserve.sv
rtl/mtm_pool.sv ../../rtl/mtm_pool.sv
rtl/mtm_bankarray.sv ../../rtl/mtm_bankarray.sv
rtl/mtm_assert.svh ../../rtl/mtm_assert.svh
mtm_formal_ingress.sv
mtm_formal_core.sv
files.f
