module crs_soft_queue_fv
  import crs_pkg::*;
(
    input logic clk,

    input logic                   alloc_req,
    input logic      [ ROW_W-1:0] alloc_start_row,
    input crs_kind_e              alloc_kind,
    input logic      [ ILV_W-1:0] alloc_ilv,
    input logic                   alloc_overrun,
    input logic                   hard_valid,
    input logic      [QIDX_W-1:0] hard_entry,
    input logic      [       3:0] hard_token,
    input logic                   soft_claim_valid,
    input logic      [QIDX_W-1:0] soft_claim_entry,
    input logic                   soft_merge_valid,
    input logic      [QIDX_W-1:0] soft_merge_entry,
    input logic      [       3:0] soft_token,
    input logic                   hdr_claim_valid,
    input logic      [QIDX_W-1:0] hdr_claim_entry,
    input logic                   hdr_merge_valid,
    input logic      [QIDX_W-1:0] hdr_merge_entry,
    input logic      [       3:0] hdr_token,
    input logic      [QIDX_W-1:0] probe_entry,
    input logic                   fetch_req
);

  localparam int unsigned Spacing = CW_MIN_CYCLES;
  // a header fetched just ahead of a four-way block
  localparam int unsigned BurstMax = ILV_MAX + 1;
  // every entry is fetched within one delay line of its allocation
  localparam int unsigned LiveMax = DELAY_CYCLES / CW_MIN_CYCLES + 1;

  // Descriptors carry a 4-bit token at both ends and zeros between, so that
  // the solver sees few free bits while a word from the wrong source still differs.
  function automatic crs_desc_t token_desc(input logic [3:0] token);
    return crs_desc_t'({token, (DESC_USED_W - 8)'(0), token});
  endfunction

  crs_desc_t  hard_desc;
  crs_merge_t soft_merge;
  crs_merge_t hdr_merge;

  assign hard_desc  = token_desc(hard_token);
  assign soft_merge = '{entry: soft_merge_entry, desc: token_desc(soft_token)};
  assign hdr_merge  = '{entry: hdr_merge_entry, desc: token_desc(hdr_token)};

  logic rst_n;
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // free constants, chosen by the solver and never written
  logic [QIDX_W-1:0] base_entry;
  logic [QIDX_W-1:0] tag_entry;

  always_ff @(posedge clk) begin
    base_entry <= base_entry;
    tag_entry  <= tag_entry;
  end

  // allocation and fetch counters, from any starting entry

  logic       [QIDX_W-1:0] alloc_next_q;
  logic       [QIDX_W-1:0] fetch_next_q;
  logic       [  QIDX_W:0] used_q;
  logic                    alloc;
  logic                    fetch;
  crs_marks_t              marks;
  logic       [ ILV_MAX:0] alloc_count;

  assign alloc = alloc_req && !alloc_overrun;
  assign fetch = fetch_req;
  assign alloc_count = (alloc_kind == KIND_HEADER) ? (ILV_MAX + 1)'(1) : ilv_depth(alloc_ilv);

  always_comb begin
    marks               = '0;
    marks.eop           = alloc_req;
    marks.eop_overrun   = alloc_overrun;
    marks.eop_entry     = alloc_next_q;
    marks.eop_start_row = alloc_start_row;
    marks.eop_kind      = alloc_kind;
    marks.eop_prof.ilv  = alloc_ilv;
  end

  always_ff @(posedge clk) begin
    if (init_q) begin
      alloc_next_q <= base_entry;
      fetch_next_q <= base_entry;
      used_q       <= '0;
    end else begin
      if (alloc) alloc_next_q <= alloc_next_q + QIDX_W'(alloc_count);
      if (fetch) fetch_next_q <= fetch_next_q + 1'b1;
      used_q <= used_q + (alloc ? (QIDX_W + 1)'(alloc_count) : '0) - (fetch ? 1'b1 : 1'b0);
    end
  end

  // an entry is live from its allocation to its fetch
  logic [QUEUE_DEPTH-1:0] window_q;

  always_ff @(posedge clk) begin
    if (init_q) begin
      window_q <= '0;
    end else begin
      if (fetch) window_q[fetch_next_q] <= 1'b0;
      for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
        if (alloc && (ILV_MAX + 1)'(slot) < alloc_count)
          window_q[alloc_next_q+QIDX_W'(slot)] <= 1'b1;
      end
    end
  end

  // codeword spacing, with the fetches of a block in consecutive cycles
  logic [3:0] since_alloc_q;
  logic [3:0] since_fetch_q;
  logic [2:0] burst_q;

  always_ff @(posedge clk) begin
    if (init_q) begin
      since_alloc_q <= 4'(Spacing);
      since_fetch_q <= 4'(Spacing);
      burst_q       <= '0;
    end else begin
      since_alloc_q <= alloc_req ? 4'd1 : (since_alloc_q == 4'(Spacing) ? since_alloc_q : since_alloc_q + 1'b1);
      since_fetch_q <= fetch ? 4'd1 : (since_fetch_q == 4'(Spacing) ? since_fetch_q : since_fetch_q + 1'b1);
      burst_q <= fetch ? (since_fetch_q == 4'd1 ? burst_q + 1'b1 : 3'd1) : burst_q;
    end
  end

  // one merge of each kind in flight
  logic soft_busy_q;
  logic hdr_busy_q;
  logic soft_ack;
  logic soft_drop;
  logic hdr_ack;
  logic hdr_drop;

  always_ff @(posedge clk) begin
    if (init_q) begin
      soft_busy_q <= 1'b0;
      hdr_busy_q  <= 1'b0;
    end else begin
      if (soft_merge_valid) soft_busy_q <= 1'b1;
      else if (soft_ack || soft_drop) soft_busy_q <= 1'b0;
      if (hdr_merge_valid) hdr_busy_q <= 1'b1;
      else if (hdr_ack || hdr_drop) hdr_busy_q <= 1'b0;
    end
  end

  // hard results no closer than every other cycle
  logic [1:0] hard_gap_q;

  always_ff @(posedge clk) begin
    if (init_q) hard_gap_q <= 2'd2;
    else hard_gap_q <= hard_valid ? 2'd1 : 2'd2;
  end

  logic      [1:0]            probe_live;
  logic      [1:0][ROW_W-1:0] probe_start_row;
  logic      [1:0][ILV_W-1:0] probe_ilv;
  logic                       result_valid;
  crs_desc_t                  result_desc;
  logic                       result_timeout;

  crs_soft_queue dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .front_queue_marks_q      (marks),
      .chien_queue_wr_valid_q   (hard_valid),
      .chien_queue_wr_entry_q   (hard_entry),
      .chien_queue_wr_desc_q    (hard_desc),
      .soft_queue_claim_valid_q (soft_claim_valid),
      .soft_queue_claim_entry_q (soft_claim_entry),
      .soft_queue_merge_valid_q (soft_merge_valid),
      .soft_queue_merge_q       (soft_merge),
      .queue_soft_merge_ack_q   (soft_ack),
      .queue_soft_merge_drop_q  (soft_drop),
      .hdr_queue_claim_valid_q  (hdr_claim_valid),
      .hdr_queue_claim_entry_q  (hdr_claim_entry),
      .hdr_queue_merge_valid_q  (hdr_merge_valid),
      .hdr_queue_merge_q        (hdr_merge),
      .queue_hdr_merge_ack_q    (hdr_ack),
      .queue_hdr_merge_drop_q   (hdr_drop),
      .out_queue_probe_entry    (probe_entry),
      .queue_out_probe_live     (probe_live),
      .queue_out_probe_start_row(probe_start_row),
      .queue_out_probe_ilv      (probe_ilv),
      .out_queue_fetch_valid    (fetch),
      .out_queue_fetch_entry    (fetch_next_q),
      .queue_out_fetch_valid_q  (result_valid),
      .queue_out_fetch_desc_q   (result_desc),
      .queue_out_fetch_timeout_q(result_timeout)
  );

  // fetch results in order
  logic [FETCH_LATENCY-1:0] fetch_pipe_q;
  logic [FETCH_LATENCY-1:0] tag_pipe_q;

  always_ff @(posedge clk) begin
    if (init_q) begin
      fetch_pipe_q <= '0;
      tag_pipe_q   <= '0;
    end else begin
      fetch_pipe_q <= {fetch_pipe_q[FETCH_LATENCY-2:0], fetch};
      tag_pipe_q   <= {tag_pipe_q[FETCH_LATENCY-2:0], fetch && fetch_next_q == tag_entry};
    end
  end

  // tagged entry
  logic                  tag_live_q;
  logic                  tag_fetched_q;
  logic                  tag_fetched_s1_q;
  logic                  tag_hard_q;
  logic                  tag_claimed_q;
  logic                  tag_merged_q;
  logic                  soft_for_tag_q;
  logic                  hdr_for_tag_q;
  crs_desc_t             tag_hard_desc_q;
  crs_desc_t             tag_merge_desc_q;
  crs_desc_t             soft_desc_q;
  crs_desc_t             hdr_desc_q;
  logic      [ILV_W-1:0] tag_ilv_q;
  logic                  tag_alloc;
  logic                  tag_fetch;
  logic                  tag_ack;

  assign tag_alloc = alloc && QIDX_W'(tag_entry - alloc_next_q) < QIDX_W'(alloc_count);
  assign tag_fetch = fetch && fetch_next_q == tag_entry;
  assign tag_ack   = (soft_ack && soft_for_tag_q) || (hdr_ack && hdr_for_tag_q);

  always_ff @(posedge clk) begin
    if (soft_merge_valid) begin
      soft_for_tag_q <= soft_merge.entry == tag_entry;
      soft_desc_q    <= soft_merge.desc;
    end
    if (hdr_merge_valid) begin
      hdr_for_tag_q <= hdr_merge.entry == tag_entry;
      hdr_desc_q    <= hdr_merge.desc;
    end
  end

  always_ff @(posedge clk) begin
    if (init_q) begin
      tag_live_q       <= 1'b0;
      tag_fetched_q    <= 1'b0;
      tag_fetched_s1_q <= 1'b0;
      tag_hard_q       <= 1'b0;
      tag_claimed_q    <= 1'b0;
      tag_merged_q     <= 1'b0;
    end else begin
      tag_fetched_s1_q <= tag_fetched_q;
      if (tag_alloc) begin
        tag_live_q    <= 1'b1;
        tag_ilv_q     <= (alloc_kind == KIND_HEADER) ? '0 : alloc_ilv;
        tag_fetched_q <= 1'b0;
        tag_hard_q    <= 1'b0;
        tag_claimed_q <= 1'b0;
        tag_merged_q  <= 1'b0;
      end
      if (tag_fetch) begin
        tag_live_q    <= 1'b0;
        tag_fetched_q <= 1'b1;
      end
      if (hard_valid && hard_entry == tag_entry) begin
        tag_hard_q      <= 1'b1;
        tag_hard_desc_q <= hard_desc;
      end
      if ((soft_claim_valid && soft_claim_entry == tag_entry) ||
          (hdr_claim_valid && hdr_claim_entry == tag_entry)) begin
        tag_claimed_q <= 1'b1;
      end
      if (soft_ack && soft_for_tag_q) begin
        tag_merged_q     <= 1'b1;
        tag_merge_desc_q <= soft_desc_q;
      end
      if (hdr_ack && hdr_for_tag_q) begin
        tag_merged_q     <= 1'b1;
        tag_merge_desc_q <= hdr_desc_q;
      end
    end
  end

  // one merge for each allocation of the tagged entry
  logic tag_merge_sent_q;
  logic tag_in_flight;

  assign tag_in_flight = (soft_busy_q && soft_for_tag_q) || (hdr_busy_q && hdr_for_tag_q);

  always_ff @(posedge clk) begin
    if (init_q) tag_merge_sent_q <= 1'b0;
    else if ((soft_merge_valid && soft_merge.entry == tag_entry) ||
             (hdr_merge_valid && hdr_merge.entry == tag_entry))
      tag_merge_sent_q <= 1'b1;
    else if (tag_alloc) tag_merge_sent_q <= 1'b0;
  end

  always_comb begin
    if (soft_merge_valid && hdr_merge_valid) assume (soft_merge.entry != hdr_merge.entry);
    if (tag_merge_sent_q || !(tag_live_q || tag_fetched_q)) begin
      assume (!(soft_merge_valid && soft_merge.entry == tag_entry));
      assume (!(hdr_merge_valid && hdr_merge.entry == tag_entry));
    end
    if (tag_alloc) assume (!tag_in_flight);
  end

  // descriptor port, watched at the array, whose read data is left free
  logic                        ram_write_tag;
  logic                        ram_read_tag;
  logic                        tag_written_q;
  logic      [DESC_USED_W-1:0] tag_word_q;
  logic      [DESC_USED_W-1:0] rdata_q;
  crs_desc_t                   tag_expect;

  assign ram_write_tag = dut.ram_en && dut.ram_we && dut.ram_addr == tag_entry;
  assign ram_read_tag  = dut.ram_en && !dut.ram_we && dut.ram_addr == tag_entry;
  // a merge written in the fetch cycle is answered in the read cycle
  always_comb begin
    if (soft_ack && soft_for_tag_q) tag_expect = soft_desc_q;
    else if (hdr_ack && hdr_for_tag_q) tag_expect = hdr_desc_q;
    else if (tag_merged_q) tag_expect = tag_merge_desc_q;
    else tag_expect = tag_hard_desc_q;
  end

  always_ff @(posedge clk) begin
    rdata_q <= dut.ram_rdata;
    if (init_q || tag_alloc) begin
      tag_written_q <= 1'b0;
    end else if (ram_write_tag) begin
      tag_written_q <= 1'b1;
      tag_word_q    <= dut.ram_wdata;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (result_valid == fetch_pipe_q[FETCH_LATENCY-1]);
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (probe_entry + QIDX_W'(slot) == tag_entry) begin
          assert (probe_live[slot] == tag_live_q);
          if (tag_live_q) assert (probe_ilv[slot] == tag_ilv_q);
        end
      end
      if (soft_ack && soft_for_tag_q) begin
        assert (!tag_fetched_s1_q);
        assert (tag_written_q && tag_word_q == DESC_USED_W'(soft_desc_q));
      end
      if (hdr_ack && hdr_for_tag_q) begin
        assert (!tag_fetched_s1_q);
        assert (tag_written_q && tag_word_q == DESC_USED_W'(hdr_desc_q));
      end
      assert (!(soft_ack && soft_drop));
      assert (!(hdr_ack && hdr_drop));
      if (tag_merged_q && !tag_alloc) assert (!ram_write_tag);
      if (tag_pipe_q[0]) begin
        assert (ram_read_tag);
        if (tag_merged_q || tag_ack || tag_hard_q) begin
          assert (tag_written_q && tag_word_q == DESC_USED_W'(tag_expect));
        end
      end
      if (tag_pipe_q[FETCH_LATENCY-1]) begin
        assert (result_timeout == (tag_claimed_q && !tag_merged_q));
        assert (result_desc == crs_desc_t'(rdata_q));
      end
    end
  end

  int backlog;

  assign backlog = 2 * int'(dut.hard_fifo_count_q) - int'(hard_gap_q == 2'd1);

  // Internal state that the tagged entry and the counters imply. These make
  // the properties above inductive, and break when the state is renamed.
  logic tag_in_fifo;

  always_comb begin
    tag_in_fifo = 1'b0;
    for (int unsigned slot = 0; slot < 4; slot++) begin
      if (2'(slot - dut.hard_fifo_rd_q) < dut.hard_fifo_count_q &&
          dut.hard_fifo_entry_q[slot] == tag_entry) begin
        tag_in_fifo = 1'b1;
        if (rst_n) begin
          assert (tag_live_q && tag_hard_q && dut.hard_fifo_desc_q[slot] == tag_hard_desc_q);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (used_q <= (QIDX_W + 1)'(LiveMax));
      if (tag_pipe_q[0]) assert (fetch_next_q == tag_entry + 1'b1);
      if (tag_pipe_q[1]) assert (fetch_next_q == tag_entry + 1'b1 + QIDX_W'(fetch_pipe_q[0]));
      if (tag_pipe_q[2])
        assert (fetch_next_q == tag_entry + 1'b1 + QIDX_W'(fetch_pipe_q[0]) + QIDX_W'(fetch_pipe_q[1]));
      assert (burst_q <= 3'(BurstMax));
      if (tag_live_q) begin
        assert (dut.ilv_q[tag_entry] == tag_ilv_q);
      end
      assert (alloc_next_q == fetch_next_q + QIDX_W'(used_q));
      assert (dut.live_q == window_q);
      assert (window_q[tag_entry] == tag_live_q);
      assert (dut.live_q[tag_entry] == tag_live_q);
      assert (dut.pending_q[tag_entry] == tag_claimed_q);
      assert (dut.merged_q[tag_entry] == (tag_merged_q || tag_ack));
      assert (dut.hard_fifo_count_q <= 3'd3);
      // A fetch burst holds the port for up to five cycles. The hard-result
      // backlog, counted as twice the fill less one for a result in the last
      // cycle, grows by at most one in a held cycle and shrinks by at least
      // one in a free one, which bounds the fill at three.
      assert (since_fetch_q != '0 && since_fetch_q <= 4'(Spacing));
      assert ((since_fetch_q == 4'd1) == fetch_pipe_q[0]);
      if (since_fetch_q == 4'd1) begin
        assert (burst_q != '0);
        assert (backlog <= int'(burst_q));
      end else begin
        assert (backlog <= 1 || backlog <= int'(burst_q) + 3 - int'(since_fetch_q));
      end
      assert (dut.hard_fifo_wr_q == dut.hard_fifo_rd_q + 2'(dut.hard_fifo_count_q));
      if (tag_hard_q && !tag_in_fifo && !tag_merged_q && !tag_ack) begin
        assert (tag_written_q && tag_word_q == DESC_USED_W'(tag_hard_desc_q));
      end
      if (tag_merged_q) assert (tag_written_q && tag_word_q == DESC_USED_W'(tag_merge_desc_q));
      assert (dut.merge_hold_valid_q == (soft_busy_q && !soft_ack && !soft_drop));
      assert (dut.hdr_hold_valid_q == (hdr_busy_q && !hdr_ack && !hdr_drop));
      if (dut.merge_hold_valid_q) begin
        assert ((dut.merge_hold_q.entry == tag_entry) == soft_for_tag_q);
        assert (dut.merge_hold_q.desc == soft_desc_q);
      end
      if (dut.hdr_hold_valid_q) begin
        assert ((dut.hdr_hold_q.entry == tag_entry) == hdr_for_tag_q);
        assert (dut.hdr_hold_q.desc == hdr_desc_q);
      end
      if (fetch_pipe_q[0]) assert (since_fetch_q == 4'd1);
      if (fetch_pipe_q[1] && !fetch_pipe_q[0]) assert (since_fetch_q == 4'd2);
      if (fetch_pipe_q[2] && fetch_pipe_q[1:0] == '0) assert (since_fetch_q == 4'd3);
      assert (dut.fetch_valid_s1 == fetch_pipe_q[0]);
      assert (dut.fetch_valid_s2 == fetch_pipe_q[1]);
      if (dut.fetch_valid_s1) assert ((dut.fetch_entry_s1 == tag_entry) == tag_pipe_q[0]);
      if (tag_pipe_q[0] || tag_pipe_q[1] || tag_pipe_q[2]) assert (tag_fetched_q && !tag_live_q);
      if (tag_pipe_q[1]) assert (dut.fetch_timeout_s2 == (tag_claimed_q && !tag_merged_q));
      if (tag_live_q) assert (!tag_fetched_q);
      if (!tag_live_q && !tag_fetched_q) begin
        assert (!tag_hard_q && !tag_claimed_q && !tag_merged_q && !tag_in_fifo);
      end
      if (tag_ack) assert (tag_live_q || tag_fetched_q);
      if (tag_in_flight || tag_merged_q) assert (tag_merge_sent_q);
      if (tag_in_flight) assert (!tag_merged_q && (tag_live_q || tag_fetched_q));
      assert (!(soft_busy_q && soft_for_tag_q && hdr_busy_q && hdr_for_tag_q));
      assert (dut.probe_far_q == dut.probe_base_q + QIDX_W'(3));
      for (int unsigned slot = 0; slot < 3; slot++) begin
        assert (dut.probe_live_q[slot] == dut.live_q[dut.probe_base_q+QIDX_W'(slot)]);
        if (dut.probe_base_q + QIDX_W'(slot) == tag_entry && tag_live_q) begin
          assert (dut.probe_ilv_q[slot] == tag_ilv_q);
        end
      end
    end
  end

  // environment
  always_comb begin
    if (rst_n) begin
      if (alloc_req) assume (since_alloc_q == 4'(Spacing));
      if (alloc_req && alloc_kind == KIND_PAYLOAD) assume (alloc_ilv <= ILV_W'(2));
      if (alloc) begin
        assume (used_q + (QIDX_W + 1)'(alloc_count) <= (QIDX_W + 1)'(LiveMax));
        for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
          if ((ILV_MAX + 1)'(slot) < alloc_count) assume (!window_q[alloc_next_q+QIDX_W'(slot)]);
        end
      end
      if (fetch) begin
        assume (used_q != '0);
        assume (since_fetch_q == 4'(Spacing) || (since_fetch_q == 4'd1 && burst_q < 3'(BurstMax)));
      end
      if (hard_valid) assume (window_q[hard_entry] && hard_gap_q >= 2'd2);
      if (hard_valid && hard_entry == tag_entry) assume (!tag_hard_q);
      if (soft_claim_valid) assume (window_q[soft_claim_entry]);
      if (hdr_claim_valid) assume (window_q[hdr_claim_entry]);
      if (soft_merge_valid) assume (!soft_busy_q);
      if (hdr_merge_valid) assume (!hdr_busy_q);
      if (fetch && fetch_next_q == tag_entry)
        assume (!tag_in_fifo && !(hard_valid && hard_entry == tag_entry));
      assume (QIDX_W'(probe_entry - dut.probe_base_q) <= QIDX_W'(1));
    end else begin
      assume (probe_entry == '0);
      assume (!alloc_req && !hard_valid && !soft_claim_valid && !hdr_claim_valid);
      assume (!soft_merge_valid && !hdr_merge_valid && !fetch);
    end
  end

endmodule
