package mtm_egress_pkg;
  import mtm_pkg::*;

  localparam age_t AgeMax = '1;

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

  // runs of a best-effort queue

  function automatic logic run_at_end(logic pool, vpos_t origin, vpos_t v);
    vpos_t offset;
    offset = v - origin;
    return pool && (offset >= VposW'(PoolSegWords));
  endfunction

  function automatic run_t run_follow(run_t run, link_t link);
    run_t  result;
    vpos_t seg_end;
    seg_end = run.origin + VposW'(PoolSegWords);
    result  = run;
    if (!link.set) begin
      return run;
    end else if (link.ret) begin
      result.pool   = 1'b0;
      result.origin = seg_end - VposW'(run.ret_count);
    end else begin
      result.seg    = link.next;
      result.origin = seg_end;
    end
    return result;
  endfunction

  function automatic logic [MaxDetours-1:0] run_enter_hits(vpos_t v,
                                                           detour_t [MaxDetours-1:0] detour);
    logic [MaxDetours-1:0] hits;
    for (int unsigned r = 0; r < MaxDetours; r++) begin
      hits[r] = detour[r].valid && (detour[r].leave == v);
    end
    return hits;
  endfunction

  // The leave positions of the valid records are distinct, so at most one record matches and
  // the record fields are combined with an and-or select instead of a priority chain.
  function automatic run_t run_enter(run_t run, vpos_t v, detour_t [MaxDetours-1:0] detour);
    logic       [MaxDetours-1:0] hits;
    run_t                        result;
    seg_t                        first;
    fix_count_t                  ret_count;
    hits = run_enter_hits(v, detour);
    first = '0;
    ret_count = '0;
    for (int unsigned r = 0; r < MaxDetours; r++) begin
      first |= hits[r] ? detour[r].first : '0;
      ret_count |= hits[r] ? detour[r].ret_count : '0;
    end
    result = run;
    if (!run.pool && hits != '0) begin
      result = '{pool: 1'b1, seg: first, origin: v, ret_count: ret_count};
    end
    return result;
  endfunction

  // a run taken to position v, which lies at most one segment end past it
  function automatic run_t run_resolve(run_t run, vpos_t v, link_t [NumPoolSegs-1:0] link,
                                       detour_t [MaxDetours-1:0] detour);
    run_t result;
    result = run;
    if (run_at_end(run.pool, run.origin, v)) begin
      result = run_follow(run, link[run.seg]);
    end
    return run_enter(result, v, detour);
  endfunction

  function automatic logic run_same(run_t a, run_t b);
    fix_count_t a_origin;
    fix_count_t b_origin;
    a_origin = fix_count_t'(a.origin);
    b_origin = fix_count_t'(b.origin);
    if (a.pool != b.pool) begin
      return 1'b0;
    end else if (a.pool) begin
      return (a.seg == b.seg) && (a.origin == b.origin) && (a.ret_count == b.ret_count);
    end
    return a_origin == b_origin;
  endfunction

endpackage
