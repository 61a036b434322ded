`verilator_config

// the package serves every build, so each build leaves some of its parameters unused
lint_off -rule UNUSEDPARAM -file "*/mtm_pkg.sv"

// the synchronized reset drives asynchronous resets and, through the assertion macros, disable iff
lint_off -rule SYNCASYNCNET -file "*rtl/mtm_*.sv"

// write grants return to the ingress ports, whose requests come from flops; the vector is only
// shared between ports, which Verilator reports as circular before splitting it
lint_off -rule UNOPTFLAT -file "*/mtm_ingress.sv" -match "*wr_gnt_i*"

// a multicast frame is written to the ring once whatever destinations take it, and each dropped
// destination is counted at its egress, so staging needs only the valid and status fields
lint_off -rule UNUSEDSIGNAL -file "*/mtm_ingress_staging.sv" -match "*'be_rsv_rsp_i'*"
