package mtm_egress_pkg;
  import mtm_pkg::*;

  localparam age_t AgeMax = '1;
  localparam age_t DecideAge = age_t'(CtStartAge - 1);

  // frame descriptor, from header parse to the last beat
  typedef struct packed {
    class_e cls;
    logic   known;
    logic   skip;
    logic   started;
    logic   refused;
    logic   passed;
    logic   errored;
    rsv_t   words;
    len_t   len_bytes;
    itime_t itime;
    age_t   age;
  } frame_desc_t;

  function automatic logic vpos_ahead(vpos_t a, vpos_t b);
    vpos_t diff;
    diff = a - b;
    return (diff != '0) && !diff[VposW-1];
  endfunction

  function automatic logic vpos_not_behind(vpos_t a, vpos_t b);
    vpos_t diff;
    diff = a - b;
    return !diff[VposW-1];
  endfunction

  function automatic rsv_t data_words(len_t len_bytes);
    return rsv_t'(len_bytes[LenW-1:2]) + rsv_t'(len_bytes[1:0] != 2'd0);
  endfunction

  function automatic age_t age_inc(age_t age);
    return (age == AgeMax) ? age : age + 1'b1;
  endfunction

  function automatic len_t bound_bytes(rsv_t rsv_words);
    return {rsv_words - 1'b1, 2'b00};
  endfunction

endpackage
