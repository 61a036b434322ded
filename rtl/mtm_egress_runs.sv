`include "mtm_assert.svh"

module mtm_egress_runs
  import mtm_pkg::*;
  import mtm_egress_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  detour_t      [ MaxDetours-1:0] detour_i,
    input  link_t        [NumPoolSegs-1:0] link_i,
    input  logic                           idle_return_i,
    input  vpos_t                          ptr_i,
    input  logic                           ptr_load_i,
    input  logic                           hdr_issue_i,
    input  logic                           frame_i,
    input  vpos_t                          base_i,
    input  vpos_t                          next_i,
    input  logic                           data_issue_i,
    input  logic                           chain_i,
    input  vpos_t                          release_i,
    input  vpos_t                          release_new_i,
    output run_t                           ptr_run_o,
    output logic                           ptr_ready_o,
    output run_t                           data_run_o,
    output logic                           data_ready_o,
    output be_read_evt_t                   read_evt_o
);

  run_t ptr_run_q, ptr_run_d;
  logic ptr_from_frame_q, ptr_from_frame_d;
  run_t data_run_q, data_run_d;
  run_t frame_run_q, frame_run_d;
  run_t release_run_q, release_run_d;
  be_read_evt_t read_evt_q, read_evt_d;

  run_t  ptr_base;
  run_t  ptr_run;
  run_t  home_run;
  run_t  data_run_next;
  run_t  data_run_same;
  run_t  release_run;
  link_t release_link;
  logic  release_follow;

  // A frame end, put-back or drop leaves the read position at most one segment end past the
  // frame header. Its run is resolved from the header run in the next cycle, which keeps the
  // link lookup off the issue path.
  assign ptr_base = ptr_from_frame_q ? frame_run_q : ptr_run_q;
  assign ptr_run = run_resolve(ptr_base, ptr_i, link_i, detour_i);

  // fixed run after an idle return, taken from the release run
  assign home_run = '{
          pool: 1'b0,
          seg: '0,
          origin: release_i - VposW'(release_run_q.ret_count),
          ret_count: release_run_q.ret_count
      };

  // both successors of the data run, so that the issue decision only selects
  assign data_run_next = run_resolve(data_run_q, next_i + 1'b1, link_i, detour_i);
  assign data_run_same = run_resolve(data_run_q, next_i, link_i, detour_i);

  // reader runs
  always_comb begin
    frame_run_d = frame_run_q;
    data_run_d  = data_run_q;
    if (hdr_issue_i) begin
      frame_run_d = ptr_run;
      data_run_d  = run_resolve(ptr_run, ptr_i + 1'b1, link_i, detour_i);
    end else if (chain_i) begin
      // the next reference becomes the frame header without a header read
      frame_run_d = data_run_q;
      data_run_d  = data_run_next;
    end else if (frame_i && !ptr_load_i) begin
      data_run_d = data_issue_i ? data_run_next : data_run_same;
    end

    ptr_run_d = ptr_run;
    ptr_from_frame_d = ptr_load_i;

    if (idle_return_i) begin
      frame_run_d = home_run;
      data_run_d = home_run;
      ptr_run_d = home_run;
      ptr_from_frame_d = 1'b0;
    end
  end

  // release run and segment release
  assign release_link = link_i[release_run_q.seg];
  assign release_follow = run_at_end(
      release_run_q.pool, release_run_q.origin, release_new_i
  ) && release_link.set;
  assign release_run = release_follow ? run_follow(release_run_q, release_link) : release_run_q;

  always_comb begin
    release_run_d = run_enter(release_run, release_new_i, detour_i);
    read_evt_d = '0;
    read_evt_d.seg = release_run_q.seg;
    read_evt_d.seg_free = release_follow;
    read_evt_d.retire = release_follow && release_link.ret;

    // the reserve releases the segment of an idle return itself
    if (idle_return_i) begin
      release_run_d = home_run;
      read_evt_d.seg_free = 1'b0;
      read_evt_d.retire = 1'b0;
    end

    if (release_run_d.pool) begin
      read_evt_d.fixed_release = release_run_d.ret_count;
    end else begin
      read_evt_d.fixed_release = fix_count_t'(release_new_i - release_run_d.origin);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_run_q <= '0;
      ptr_from_frame_q <= 1'b0;
      data_run_q <= '0;
      frame_run_q <= '0;
      release_run_q <= '0;
      read_evt_q <= '0;
    end else begin
      ptr_run_q <= ptr_run_d;
      ptr_from_frame_q <= ptr_from_frame_d;
      data_run_q <= data_run_d;
      frame_run_q <= frame_run_d;
      release_run_q <= release_run_d;
      read_evt_q <= read_evt_d;
    end
  end

  assign ptr_run_o = ptr_run;
  assign ptr_ready_o = !run_at_end(ptr_run.pool, ptr_run.origin, ptr_i);
  assign data_run_o = data_run_q;
  assign data_ready_o = !run_at_end(data_run_q.pool, data_run_q.origin, next_i);
  assign read_evt_o = read_evt_q;

  // reads lie in the segment their run names
  `MTM_ASSERT(a_header_in_run, hdr_issue_i |-> ptr_ready_o)
  `MTM_ASSERT(a_frame_in_run, frame_i |-> !run_at_end(frame_run_q.pool, frame_run_q.origin, base_i))
  `MTM_ASSERT(a_load_alone, !(ptr_load_i && hdr_issue_i))
  `MTM_ASSERT(a_chain_in_run, chain_i |-> ptr_load_i && data_ready_o)

  // at most one record leaves at a position
  `MTM_ASSERT(a_ptr_one_record, $onehot0(run_enter_hits(ptr_i, detour_i)))
  `MTM_ASSERT(a_next_one_record, $onehot0(run_enter_hits(next_i + 1'b1, detour_i)))
  `MTM_ASSERT(a_release_one_record, $onehot0(run_enter_hits(release_new_i, detour_i)))

  // a segment end is passed only through a set link
  `MTM_ASSERT(a_open_link_at_end,
              run_at_end(release_run_d.pool, release_run_d.origin, release_new_i
              ) |-> (release_new_i - release_run_d.origin) == VposW'(PoolSegWords))
  `MTM_ASSERT(a_ptr_open_link_at_end,
              !ptr_ready_o |-> (ptr_i - ptr_run.origin) == VposW'(PoolSegWords))
  `MTM_ASSERT(
      a_seg_free_release_run,
      read_evt_d.seg_free |-> release_run_q.pool && release_link.set && (read_evt_d.seg == release_run_q.seg))
  `MTM_ASSERT(a_retire_on_return, read_evt_o.retire |-> read_evt_o.seg_free)

  // release stays behind the read position and names the same segment there
  `MTM_ASSERT(a_release_behind_read, vpos_not_behind(frame_i ? next_i : ptr_i, release_i))
  `MTM_ASSERT(a_release_behind_frame, frame_i |-> vpos_not_behind(base_i, release_i))
  // A reference releases with its frame end, when the read position's run is not resolved yet.
  `MTM_ASSERT(a_release_run_matches,
              !frame_i && !ptr_from_frame_q && (release_i == ptr_i) |-> run_same(release_run_q,
                                                                                 ptr_base))
  `MTM_ASSERT(a_idle_return_pool, idle_return_i |-> release_run_q.pool)

endmodule
