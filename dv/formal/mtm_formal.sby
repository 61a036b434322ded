[tasks]
words_bmc words bmc
words_bmc_ring1 words bmc
value_bmc value bmc
value_bmc_ring1 value bmc
order_bmc order bmc
order_bmc_ring1 order bmc
banks_pdr banks pdr
banks_pdr_ring1 banks pdr
own_ind own ind
own_ind_ring1 own ind
segs_bmc segs bmc
segs_bmc_ring1 segs bmc
grant_bmc grant bmc
grant_bmc_ring1 grant bmc
ring_bmc ring bmc
ring_bmc_ring1 ring bmc
reach cover
reach_ring1 cover
lend_ring1 cover
reach_near cover
reach_near_ring1 cover
reach_far cover far
reach_far_ring1 cover far
words_deep deep
words_deep_ring1 deep
value_deep deep
value_deep_ring1 deep
order_deep deep
order_deep_ring1 deep
segs_deep deep
segs_deep_ring1 deep

[options]
bmc: mode bmc
words: depth 12
value: depth 13
order: depth 13
segs_bmc: depth 16
segs_bmc_ring1: depth 15
grant: depth 24
own: depth 8
ring: depth 16
pdr: mode prove
ind: mode prove
cover: mode cover
reach: depth 26
reach_ring1: depth 24
lend_ring1: depth 24
reach_near: depth 26
reach_far: depth 26
reach_near_ring1: depth 24
reach_far_ring1: depth 24
far: skip 22
deep: mode bmc
deep: depth 24
multiclock off
vcd_sim on

[engines]
bmc: smtbmc bitwuzla
ind: smtbmc bitwuzla
cover: smtbmc bitwuzla
pdr: abc pdr
deep: smtbmc bitwuzla

[script]
words_bmc: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00000001 -G RingSize=0 -G Threshold=0 -f files.f --top mtm_formal_core
words_bmc_ring1: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00000001 -G RingSize=1 -G Threshold=0 -f files.f --top mtm_formal_core
value_bmc: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00010000 -G RingSize=0 -G Threshold=0 -f files.f --top mtm_formal_core
value_bmc_ring1: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00010000 -G RingSize=1 -G Threshold=0 -f files.f --top mtm_formal_core
order_bmc: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00000010 -G RingSize=0 -G Threshold=0 -f files.f --top mtm_formal_core
order_bmc_ring1: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00000010 -G RingSize=1 -G Threshold=0 -f files.f --top mtm_formal_core
banks_pdr: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00000100 -G RingSize=0 -G Threshold=0 -f files.f --top mtm_formal_core
own_ind: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b10000000 -G RingSize=0 -G Threshold=0 -f files.f --top mtm_formal_core
banks_pdr_ring1: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00000100 -G RingSize=1 -G Threshold=0 -f files.f --top mtm_formal_core
own_ind_ring1: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b10000000 -G RingSize=1 -G Threshold=0 -f files.f --top mtm_formal_core
segs_bmc: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00100000 -G RingSize=0 -G Threshold=0 -f files.f --top mtm_formal_core
segs_bmc_ring1: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00100000 -G RingSize=1 -G Threshold=0 -f files.f --top mtm_formal_core
grant_bmc: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00001000 -G RingSize=0 -G Threshold=0 -G GrantBound=17 -f files.f --top mtm_formal_core
grant_bmc_ring1: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00001000 -G RingSize=1 -G Threshold=0 -G GrantBound=17 -f files.f --top mtm_formal_core
ring_bmc: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b01000000 -G RingSize=0 -G Threshold=0 -f files.f --top mtm_formal_core
ring_bmc_ring1: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b01000000 -G RingSize=1 -G Threshold=0 -f files.f --top mtm_formal_core
reach: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00000000 -G RingSize=0 -G Threshold=0 -G GrantBound=8 -f files.f --top mtm_formal_core
reach_ring1: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00000000 -G RingSize=1 -G Threshold=0 -G GrantBound=8 -f files.f --top mtm_formal_core
reach_near: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00000000 -G RingSize=0 -G Threshold=0 -G GrantBound=8 -G Covers=2 -f files.f --top mtm_formal_core
reach_near_ring1: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00000000 -G RingSize=1 -G Threshold=0 -G GrantBound=8 -G Covers=2 -f files.f --top mtm_formal_core
reach_far: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00000000 -G RingSize=0 -G Threshold=0 -G GrantBound=8 -G Covers=3 -f files.f --top mtm_formal_core
reach_far_ring1: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00000000 -G RingSize=1 -G Threshold=0 -G GrantBound=8 -G Covers=3 -f files.f --top mtm_formal_core
lend_ring1: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00000000 -G RingSize=1 -G Threshold=0 -G GrantBound=8 -G Covers=1 -f files.f --top mtm_formal_core
words_deep: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00000001 -G RingSize=0 -G Threshold=0 -f files.f --top mtm_formal_core
words_deep_ring1: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00000001 -G RingSize=1 -G Threshold=0 -f files.f --top mtm_formal_core
value_deep: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00010000 -G RingSize=0 -G Threshold=0 -f files.f --top mtm_formal_core
value_deep_ring1: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00010000 -G RingSize=1 -G Threshold=0 -f files.f --top mtm_formal_core
order_deep: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00000010 -G RingSize=0 -G Threshold=0 -f files.f --top mtm_formal_core
order_deep_ring1: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00000010 -G RingSize=1 -G Threshold=0 -f files.f --top mtm_formal_core
segs_deep: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00100000 -G RingSize=0 -G Threshold=0 -f files.f --top mtm_formal_core
segs_deep_ring1: read_slang -DMTM_BUILD_FORMAL -DSYNTHESIS -Irtl -G Check=8'b00100000 -G RingSize=1 -G Threshold=0 -f files.f --top mtm_formal_core
prep -top mtm_formal_core

[files]
rtl/mtm_pkg.sv ../../rtl/mtm_pkg.sv
rtl/mtm_sram_sp.sv ../../rtl/mtm_sram_sp.sv
rtl/mtm_sram_2p.sv ../../rtl/mtm_sram_2p.sv
rtl/mtm_reserve_age.sv ../../rtl/mtm_reserve_age.sv
rtl/mtm_reserve_arb.sv ../../rtl/mtm_reserve_arb.sv
rtl/mtm_reserve_sched.sv ../../rtl/mtm_reserve_sched.sv
rtl/mtm_reserve_be.sv ../../rtl/mtm_reserve_be.sv
rtl/mtm_reserve_frontier.sv ../../rtl/mtm_reserve_frontier.sv
rtl/mtm_reserve.sv ../../rtl/mtm_reserve.sv
rtl/mtm_pool.sv ../../rtl/mtm_pool.sv
rtl/mtm_bankarray.sv ../../rtl/mtm_bankarray.sv
rtl/mtm_assert.svh ../../rtl/mtm_assert.svh
mtm_check_pkg.sv
mtm_formal_ingress.sv
mtm_formal_core.sv
files.f
