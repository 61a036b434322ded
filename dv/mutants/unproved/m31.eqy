[gold]
read_slang -DSYNTHESIS -Igold gold/mtm_pkg.sv gold/mtm_gate_pkg.sv gold/mtm_gate_guard.sv --top mtm_gate_guard
prep -top mtm_gate_guard

[gate]
read_slang -DSYNTHESIS -Igate gate/mtm_pkg.sv gate/mtm_gate_pkg.sv gate/mtm_gate_guard.sv --top mtm_gate_guard
prep -top mtm_gate_guard

[strategy sat]
use sat
depth 5
