package mtm_check_pkg;
  import mtm_pkg::*;

  // bank geometry shared by the proofs and the top-level checker

  function automatic logic pool_bank(bank_t bank);
    return int'(bank) >= NumFixedBanks;
  endfunction

  function automatic seg_t seg_of_bank(bank_t bank);
    return seg_t'((int'(bank) - NumFixedBanks) >> PoolSegShift);
  endfunction

  // ingress model states of the proofs, which the harness lemmas read
  typedef enum logic [2:0] {
    SchedIdle,
    SchedDecide,
    SchedWait,
    SchedHeader,
    SchedData,
    SchedRewrite
  } model_sched_e;

  typedef enum logic [1:0] {
    BeIdle,
    BeRequest,
    BeWait,
    BeWrite
  } model_be_e;

endpackage
