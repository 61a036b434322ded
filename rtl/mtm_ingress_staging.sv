`include "mtm_assert.svh"

module mtm_ingress_staging
  import mtm_pkg::*;
#(
    parameter int unsigned DescDepth = 64,
    parameter int unsigned BufDepth  = 3
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        beat_valid_i,
    input  logic        beat_first_i,
    input  logic        beat_last_i,
    input  logic        beat_fcs_error_i,
    input  logic        beat_bad_keep_i,
    input  len_t        beat_bytes_i,
    input  word_t       beat_data_i,
    input  portmap_t    beat_dest_i,
    input  itime_t      beat_itime_i,
    output be_rsv_req_t be_rsv_req_o,
    input  logic        be_rsv_ack_i,
    input  be_rsv_rsp_t be_rsv_rsp_i,
    output wr_req_t     wr_req_o,
    input  logic        wr_take_i,
    output ing_evt_t    evt_o
);

  localparam int unsigned AddrW = $clog2(StagingWords);
  localparam int unsigned PtrW = AddrW + 1;
  localparam int unsigned MaxDataWords = MaxFrameWords - 1;
  localparam int unsigned DescIdxW = $clog2(DescDepth);
  localparam int unsigned DescRamWidth = 64;
  localparam int unsigned BufW = $clog2(BufDepth + 1);

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [DescIdxW-1:0] desc_idx_t;
  typedef logic [DescIdxW:0] desc_count_t;
  typedef logic [BufW-1:0] buf_count_t;
  typedef logic [DescRamWidth-1:0] desc_word_t;

  typedef struct packed {
    len_t     len;
    portmap_t dest;
    itime_t   itime;
  } desc_t;

  localparam int unsigned DescBits = $bits(desc_t);

  typedef enum logic [1:0] {
    CopyIdle,
    CopyRequest,
    CopyWait,
    CopyWrite
  } copy_state_e;

  // staging write side
  ptr_t wr_ptr_q;
  ptr_t commit_ptr_q;
  ptr_t rd_ptr_q;
  rsv_t words_q;
  logic full_q;
  logic long_q;
  logic bad_keep_q;
  portmap_t dest_q;
  itime_t itime_q;

  rsv_t index;
  logic long_now;
  logic room;
  logic full_now;
  logic store;
  logic bad_keep;
  len_t frame_len;
  logic frame_end;
  logic desc_full;
  logic drop_full;
  logic oversize;
  logic runt;
  logic frame_good;

  // descriptors
  desc_idx_t desc_wr_q;
  desc_idx_t desc_rd_q;
  desc_count_t desc_count_q;
  logic desc_head_valid_q;
  desc_t desc_new;
  desc_t desc_head;
  logic desc_push;
  logic desc_pop;
  logic desc_fetch;
  desc_word_t desc_rdata;

  // copy-out
  copy_state_e state_q;
  copy_state_e state_d;
  be_rsv_req_t rsv_req_q;
  be_rsv_req_t rsv_req_d;
  wr_req_t req_q;
  wr_req_t req_d;
  rsv_t head_words;
  rsv_t reads_left_q;
  rsv_t reads_left_d;
  rsv_t words_left_q;
  rsv_t words_left_d;
  ptr_t frame_end_q;
  ptr_t frame_end_d;
  ptr_t rd_ptr_d;
  logic refused;
  logic req_free;

  // read buffer
  word_t [BufDepth-1:0] buf_q;
  word_t [BufDepth-1:0] buf_d;
  buf_count_t buf_count_q;
  buf_count_t buf_count_d;
  buf_count_t buf_kept;
  logic inflight_q;
  logic ram_rd;
  word_t ram_rd_data;
  logic buf_pop;

  header_t header;
  ing_evt_t evt;

  // assertion terms
  logic last_take;
  logic buf_drained;

  logic unused_desc_pad;
  assign unused_desc_pad = ^desc_rdata[DescRamWidth-1:DescBits];

  // frame checks
  assign index = beat_first_i ? '0 : words_q;
  assign long_now = (!beat_first_i && long_q) || (index >= rsv_t'(MaxDataWords));
  assign room = (wr_ptr_q - rd_ptr_q) != ptr_t'(StagingWords);
  assign full_now = (!beat_first_i && full_q) || (!long_now && !room);
  assign store = beat_valid_i && !full_now && !long_now;
  assign bad_keep = (!beat_first_i && bad_keep_q) || beat_bad_keep_i;
  assign frame_len = len_t'(index) * len_t'(WordBytes) + beat_bytes_i;
  assign frame_end = beat_valid_i && beat_last_i;

  assign desc_full = desc_count_q == desc_count_t'(DescDepth);
  assign drop_full = full_now || desc_full;
  assign oversize = long_now || (frame_len > len_t'(MaxFrameBytes));
  assign runt = frame_len < len_t'(MinFrameBytes);
  assign frame_good = !drop_full && !oversize && !runt && !bad_keep && !beat_fcs_error_i;
  assign desc_push = frame_end && frame_good;

  assign desc_new = '{
          len: frame_len,
          dest: beat_first_i ? beat_dest_i : dest_q,
          itime: beat_first_i ? beat_itime_i : itime_q
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      commit_ptr_q <= '0;
      words_q <= '0;
      full_q <= 1'b0;
      long_q <= 1'b0;
      bad_keep_q <= 1'b0;
      dest_q <= '0;
      itime_q <= '0;
    end else if (beat_valid_i) begin
      words_q <= long_now ? index : index + rsv_t'(1);
      full_q <= full_now;
      long_q <= long_now;
      bad_keep_q <= bad_keep;
      if (beat_first_i) begin
        dest_q  <= beat_dest_i;
        itime_q <= beat_itime_i;
      end

      // Dropped frames roll the write pointer back, so staging only ever holds good frames.
      if (frame_end && frame_good) begin
        wr_ptr_q <= wr_ptr_q + ptr_t'(store);
        commit_ptr_q <= wr_ptr_q + ptr_t'(store);
      end else if (frame_end) begin
        wr_ptr_q <= commit_ptr_q;
      end else begin
        wr_ptr_q <= wr_ptr_q + ptr_t'(store);
      end
    end
  end

  // descriptor fifo
  // The oldest descriptor is read into the RAM output and stays there until the reservation
  // response, because no other read is made while it is held. A write at tlast wins the port
  // and a fetch that loses retries in the next cycle.
  assign desc_fetch = !desc_head_valid_q && (desc_count_q != '0) && !desc_push;
  assign desc_head  = desc_t'(desc_rdata[DescBits-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_wr_q <= '0;
      desc_rd_q <= '0;
      desc_count_q <= '0;
      desc_head_valid_q <= 1'b0;
    end else begin
      desc_wr_q <= desc_wr_q + desc_idx_t'(desc_push);
      desc_rd_q <= desc_rd_q + desc_idx_t'(desc_pop);
      desc_count_q <= desc_count_q + desc_count_t'(desc_push) - desc_count_t'(desc_pop);
      desc_head_valid_q <= desc_fetch || (desc_head_valid_q && !desc_pop);
    end
  end

  mtm_sram_sp #(
      .Depth(DescDepth),
      .Width(DescRamWidth)
  ) u_desc_ram (
      .clk_i  (clk_i),
      .req_i  (desc_push || desc_fetch),
      .we_i   (desc_push),
      .addr_i (desc_push ? desc_wr_q : desc_rd_q),
      .wdata_i(desc_word_t'(desc_new)),
      .rdata_o(desc_rdata)
  );

  // copy-out control
  assign head_words = words_of(desc_head.len) - rsv_t'(1);
  assign refused = (state_q == CopyWait) && be_rsv_rsp_i.valid && (be_rsv_rsp_i.status != RsvOk);
  assign req_free = !req_q.valid || wr_take_i;

  assign header = '{
          itime: desc_head.itime,
          mcref: 1'b0,
          errored: 1'b0,
          open: 1'b0,
          rsv_words: words_of(desc_head.len),
          len_bytes: desc_head.len
      };

  always_comb begin
    state_d = state_q;
    rsv_req_d = rsv_req_q;
    req_d = req_q;
    reads_left_d = reads_left_q - rsv_t'(ram_rd);
    words_left_d = words_left_q;
    frame_end_d = frame_end_q;
    rd_ptr_d = rd_ptr_q + ptr_t'(ram_rd);
    desc_pop = 1'b0;
    buf_pop = 1'b0;
    evt = '0;

    unique case (state_q)
      CopyIdle: begin
        if (desc_head_valid_q) begin
          rsv_req_d = '{valid: 1'b1, dest: desc_head.dest, words: words_of(desc_head.len)};
          reads_left_d = head_words;
          frame_end_d = rd_ptr_q + ptr_t'(head_words);
          state_d = CopyRequest;
        end
      end

      CopyRequest: begin
        if (be_rsv_ack_i) begin
          rsv_req_d.valid = 1'b0;
          state_d = CopyWait;
        end
      end

      CopyWait: begin
        if (be_rsv_rsp_i.valid && !refused) begin
          req_d = '{
              valid: 1'b1,
              cls: ClassBestEffort,
              last: 1'b0,
              rewrite: 1'b0,
              data: header
          };
          words_left_d = head_words;
          desc_pop = 1'b1;
          evt.frame_in = 1'b1;
          state_d = CopyWrite;
        end else if (refused) begin
          reads_left_d = '0;
          rd_ptr_d = frame_end_q;
          desc_pop = 1'b1;
          evt.be_full = be_rsv_rsp_i.status == RsvQueueFull;
          evt.pool_full = be_rsv_rsp_i.status == RsvPoolFull;
          evt.ring_drop = be_rsv_rsp_i.status == RsvRingDrop;
          state_d = CopyIdle;
        end
      end

      CopyWrite: begin
        if (wr_take_i && req_q.last) begin
          req_d.valid = 1'b0;
          state_d = CopyIdle;
        end else if (req_free && (buf_count_q != '0)) begin
          req_d = '{
              valid: 1'b1,
              cls: ClassBestEffort,
              last: words_left_q == rsv_t'(1),
              rewrite: 1'b0,
              data: buf_q[0]
          };
          words_left_d = words_left_q - rsv_t'(1);
          buf_pop = 1'b1;
        end else if (wr_take_i) begin
          req_d.valid = 1'b0;
        end
      end

      default: state_d = CopyIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CopyIdle;
      rsv_req_q <= '0;
      req_q <= '0;
      reads_left_q <= '0;
      words_left_q <= '0;
      frame_end_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      state_q <= state_d;
      rsv_req_q <= rsv_req_d;
      req_q <= req_d;
      reads_left_q <= reads_left_d;
      words_left_q <= words_left_d;
      frame_end_q <= frame_end_d;
      rd_ptr_q <= rd_ptr_d;
    end
  end

  // staging reads
  // Reads start at the request, ahead of the response, so the header and the first data word go
  // out back to back. A refused frame throws the prefetched words away.
  assign ram_rd = (state_q != CopyIdle) && (reads_left_q != '0) && !refused &&
      ((buf_count_q + buf_count_t'(inflight_q)) < buf_count_t'(BufDepth));
  assign buf_kept = buf_count_q - buf_count_t'(buf_pop);

  always_comb begin
    for (int unsigned i = 0; i < BufDepth; i++) begin
      if (buf_pop && (i + 1 < BufDepth)) begin
        buf_d[i] = buf_q[i+1];
      end else begin
        buf_d[i] = buf_q[i];
      end
    end
    if (inflight_q) begin
      buf_d[buf_kept] = ram_rd_data;
    end
    buf_count_d = refused ? '0 : buf_kept + buf_count_t'(inflight_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_count_q <= '0;
      inflight_q  <= 1'b0;
    end else begin
      buf_count_q <= buf_count_d;
      inflight_q  <= ram_rd;
    end
  end

  always_ff @(posedge clk_i) begin
    buf_q <= buf_d;
  end

  mtm_sram_2p #(
      .Depth(StagingWords),
      .Width(WordBits)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (store),
      .wr_addr_i(wr_ptr_q[AddrW-1:0]),
      .wr_data_i(beat_data_i),
      .rd_en_i  (ram_rd),
      .rd_addr_i(rd_ptr_q[AddrW-1:0]),
      .rd_data_o(ram_rd_data)
  );

  // events
  always_comb begin
    evt_o = evt;
    if (frame_end) begin
      evt_o.staging_full = drop_full;
      evt_o.oversize = !drop_full && oversize;
      evt_o.runt = !drop_full && !oversize && runt;
      evt_o.bad_tkeep = !drop_full && !oversize && !runt && bad_keep;
      evt_o.fcs_error = !drop_full && !oversize && !runt && !bad_keep && beat_fcs_error_i;
    end
  end

  assign be_rsv_req_o = rsv_req_q;
  assign wr_req_o = req_q;

  // reservation handshake
  `MTM_ASSERT(BeReqStable, rsv_req_q.valid && !be_rsv_ack_i |=> $stable(rsv_req_q))
  `MTM_ASSERT(BeAckOnRequest, be_rsv_ack_i |-> rsv_req_q.valid)
  `MTM_ASSERT(BeOneOutstanding, be_rsv_rsp_i.valid |-> (state_q == CopyWait))
  `MTM_ASSERT(BeRequestOnlyIdleContext, rsv_req_q.valid |-> !req_q.valid)

  // write slot
  `MTM_ASSERT(BeWriteStable, req_q.valid && !wr_take_i |=> $stable(req_q))
  `MTM_ASSERT(BeTakeValid, wr_take_i |-> req_q.valid)

  // staging, descriptors and read buffer
  assign last_take   = (state_q == CopyWrite) && wr_take_i && req_q.last;
  assign buf_drained = (buf_count_q == '0) && !inflight_q && (reads_left_q == '0);

  `MTM_ASSERT(StagingNoOverflow, store |-> room)
  `MTM_ASSERT(StagingCommitted, ram_rd |-> (rd_ptr_q != commit_ptr_q))
  `MTM_ASSERT(DescNoOverflow, desc_push |-> !desc_full)
  `MTM_ASSERT(DescNoUnderflow, desc_pop |-> (desc_count_q != '0))
  `MTM_ASSERT(DescPopHead, desc_pop |-> desc_head_valid_q)
  `MTM_ASSERT(DescHeadStored, desc_head_valid_q |-> (desc_count_q != '0))
  `MTM_ASSERT_KNOWN(DescHeadKnown, desc_head_valid_q ? desc_head : '0)
  `MTM_ASSERT(BufNoOverflow, inflight_q |-> (buf_kept < buf_count_t'(BufDepth)))
  `MTM_ASSERT(BufNoUnderflow, buf_pop |-> (buf_count_q != '0))
  `MTM_ASSERT(BufEmptyAtEnd, last_take |-> buf_drained)
  `MTM_COVER(StagingFull, frame_end && full_now)
  `MTM_COVER(DescFull, frame_end && desc_full)
  `MTM_COVER(DescFetchRetried, !desc_head_valid_q && (desc_count_q != '0) && desc_push)
  `MTM_COVER(BeRefused, refused)

endmodule
