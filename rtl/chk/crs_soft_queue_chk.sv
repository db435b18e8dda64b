module crs_soft_queue_chk
  import crs_pkg::*;
#(
    parameter int unsigned CORR_LIMIT = CORR_MAX
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // entry fields only
    input crs_marks_t front_queue_marks_q,
    // verilator lint_on UNUSEDSIGNAL

    input logic                               chien_queue_wr_valid_q,
    input logic       [QIDX_W-1:0]            chien_queue_wr_entry_q,
    input crs_desc_t                          chien_queue_wr_desc_q,
    input logic                               soft_queue_claim_valid_q,
    input logic       [QIDX_W-1:0]            soft_queue_claim_entry_q,
    input logic                               soft_queue_merge_valid_q,
    input crs_merge_t                         soft_queue_merge_q,
    input logic                               queue_soft_merge_ack_q,
    input logic                               queue_soft_merge_drop_q,
    input logic                               hdr_queue_claim_valid_q,
    input logic       [QIDX_W-1:0]            hdr_queue_claim_entry_q,
    input logic                               hdr_queue_merge_valid_q,
    input crs_merge_t                         hdr_queue_merge_q,
    input logic                               queue_hdr_merge_ack_q,
    input logic                               queue_hdr_merge_drop_q,
    input logic                               out_queue_fetch_valid,
    input logic       [QIDX_W-1:0]            out_queue_fetch_entry,
    input logic                               queue_out_fetch_valid_q,
    input crs_desc_t                          queue_out_fetch_desc_q,
    input logic                               queue_out_fetch_timeout_q,
    input logic       [QIDX_W-1:0]            out_queue_probe_entry,
    input logic       [       1:0]            queue_out_probe_live,
    input logic       [       1:0][ROW_W-1:0] queue_out_probe_start_row,
    input logic       [       1:0][ILV_W-1:0] queue_out_probe_ilv,

    input logic                                    alloc,
    input logic       [    ILV_MAX-1:0]            alloc_slot,
    input logic       [      ILV_W-1:0]            alloc_ilv,
    input logic       [QUEUE_DEPTH-1:0][ILV_W-1:0] ilv_q,
    input logic       [QUEUE_DEPTH-1:0]            live_q,
    input logic       [QUEUE_DEPTH-1:0]            merged_q,
    input logic       [QUEUE_DEPTH-1:0][ROW_W-1:0] start_row_q,
    input logic       [     QIDX_W-1:0]            probe_base_q,
    input logic       [            2:0]            probe_live_q,
    input logic       [            2:0][ROW_W-1:0] probe_start_row_q,
    input crs_kind_e  [QUEUE_DEPTH-1:0]            kind_q,
    input logic                                    hard_hold_valid_q,
    input logic                                    hard_leave,
    input logic                                    hard_go,
    input logic       [     QIDX_W-1:0]            hard_hold_entry_q,
    input logic       [            2:0]            hard_fifo_count_q,
    input logic                                    merge_hold_valid_q,
    input logic                                    merge_leave,
    input logic                                    merge_go,
    // verilator lint_off UNUSEDSIGNAL
    // entry only
    input crs_merge_t                              merge_hold_q
    // verilator lint_on UNUSEDSIGNAL
);

  // The first evaluation in Verilator can show a clock edge at time zero on the random initial
  // values, before the testbench drives any pin, so checks start after a reset seen later.
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    if (!rst_n && ($realtime > 0)) reset_seen <= 1'b1;
  end

  // expected entries
  logic [QIDX_W-1:0] alloc_next_q;
  logic [QIDX_W-1:0] fetch_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_next_q <= '0;
      fetch_next_q <= '0;
    end else begin
      if (alloc) begin
        alloc_next_q <= alloc_next_q + QIDX_W'(ilv_depth(alloc_ilv));
      end
      if (out_queue_fetch_valid) begin
        fetch_next_q <= fetch_next_q + 1'b1;
      end
    end
  end

  // allocation
  for (genvar slot = 0; slot < ILV_MAX; slot++) begin : g_alloc
    logic [QIDX_W-1:0] entry;

    assign entry = front_queue_marks_q.eop_entry + QIDX_W'(slot);

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        alloc_slot[slot] |-> !live_q[entry])
    else $error("queue overflow, entry %0d allocated while live", entry);

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        alloc_slot[slot] == (alloc && slot < ilv_depth(
        alloc_ilv
    )))
    else $error("codeword %0d of a block allocated wrongly", slot);
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      alloc && front_queue_marks_q.eop_kind == KIND_HEADER |-> alloc_ilv == '0)
  else $error("header allocated as a block");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      alloc |-> front_queue_marks_q.eop_entry == alloc_next_q)
  else $error("entry %0d allocated out of order", front_queue_marks_q.eop_entry);

  // fetch
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_queue_fetch_valid |-> live_q[out_queue_fetch_entry])
  else $error("queue underflow, entry %0d fetched while not live", out_queue_fetch_entry);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_queue_fetch_valid |-> out_queue_fetch_entry == fetch_next_q)
  else $error("entry %0d fetched out of order", out_queue_fetch_entry);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_queue_fetch_valid |-> ##3 queue_out_fetch_valid_q)
  else $error("fetch result missing");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      queue_out_fetch_valid_q |-> $past(
      out_queue_fetch_valid, 3
  ))
  else $error("fetch result without a fetch");

  // probe window
  logic [QIDX_W-1:0] probe_move;

  assign probe_move = out_queue_probe_entry - probe_base_q;

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) probe_move <= QIDX_W'(1))
  else $error("probe moved from entry %0d to %0d", probe_base_q, out_queue_probe_entry);

  for (genvar slot = 0; slot < 2; slot++) begin : g_answer
    logic [QIDX_W-1:0] entry;

    assign entry = out_queue_probe_entry + QIDX_W'(slot);

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        queue_out_probe_live[slot] == live_q[entry] && (!queue_out_probe_live[slot] ||
        (queue_out_probe_start_row[slot] == start_row_q[entry] &&
        queue_out_probe_ilv[slot] == ilv_q[entry])))
    else $error("probe answer for entry %0d differs from its state", entry);
  end

  for (genvar slot = 0; slot < 3; slot++) begin : g_window
    logic [QIDX_W-1:0] entry;

    assign entry = probe_base_q + QIDX_W'(slot);

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        probe_live_q[slot] == live_q[entry] &&
        (!probe_live_q[slot] || probe_start_row_q[slot] == start_row_q[entry]))
    else $error("probe window differs from entry %0d", entry);
  end

  // hard results and claims
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      chien_queue_wr_valid_q |->
      live_q[chien_queue_wr_entry_q] && kind_q[chien_queue_wr_entry_q] == KIND_PAYLOAD)
  else
    $error("hard result for entry %0d, which is not a live payload entry", chien_queue_wr_entry_q);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      soft_queue_claim_valid_q |-> live_q[soft_queue_claim_entry_q])
  else $error("claim of entry %0d, which is not live", soft_queue_claim_entry_q);

  // holding registers
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      chien_queue_wr_valid_q |-> (hard_fifo_count_q < 3'd4) || hard_leave)
  else $error("hard result fifo overflow");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      hard_leave |-> hard_hold_valid_q)
  else $error("hard result fifo underflow");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      soft_queue_merge_valid_q |-> !merge_hold_valid_q || merge_leave)
  else $error("merge holding register overflow");

  // merges
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      merge_go |-> live_q[merge_hold_q.entry])
  else $error("merge written into locked entry %0d", merge_hold_q.entry);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(queue_soft_merge_ack_q && queue_soft_merge_drop_q))
  else $error("merge both acknowledged and dropped");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(queue_hdr_merge_ack_q && queue_hdr_merge_drop_q))
  else $error("header merge both acknowledged and dropped");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      hard_go |-> !merged_q[hard_hold_entry_q])
  else $error("hard result written over the merged result of entry %0d", hard_hold_entry_q);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      soft_queue_merge_valid_q && out_queue_fetch_valid &&
      soft_queue_merge_q.entry == out_queue_fetch_entry |-> ##2 queue_soft_merge_drop_q)
  else $error("merge that met a fetch of its entry was not dropped");

  // merges in flight
  // A merge is answered one cycle after its write, and the port may send its
  // next merge in the write cycle, so an answer is matched with the copy from
  // one cycle earlier.
  crs_merge_t soft_sent_q;
  crs_merge_t soft_written_q;
  crs_merge_t hdr_sent_q;
  crs_merge_t hdr_written_q;

  always_ff @(posedge clk) begin
    if (soft_queue_merge_valid_q) begin
      soft_sent_q <= soft_queue_merge_q;
    end
    if (hdr_queue_merge_valid_q) begin
      hdr_sent_q <= hdr_queue_merge_q;
    end
    soft_written_q <= soft_sent_q;
    hdr_written_q  <= hdr_sent_q;
  end

  // hard results in arrival order, popped as they leave the hard-result fifo
  logic [3:0][QIDX_W-1:0] hard_wait_entry_q;
  logic [1:0]             hard_wait_wr_q;
  logic [1:0]             hard_wait_rd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hard_wait_wr_q <= '0;
      hard_wait_rd_q <= '0;
    end else begin
      if (chien_queue_wr_valid_q) begin
        hard_wait_wr_q <= hard_wait_wr_q + 1'b1;
      end
      if (hard_leave) begin
        hard_wait_rd_q <= hard_wait_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chien_queue_wr_valid_q) begin
      hard_wait_entry_q[hard_wait_wr_q] <= chien_queue_wr_entry_q;
    end
  end

  // entry records
  // The descriptor record holds the hard result until a merge is acknowledged
  // and the merge from then on, so a later hard result does not replace it.
  logic      [QUEUE_DEPTH-1:0] entry_open_q;
  logic      [QUEUE_DEPTH-1:0] entry_claimed_q;
  logic      [QUEUE_DEPTH-1:0] entry_merged_q;
  logic      [QUEUE_DEPTH-1:0] entry_hard_done_q;
  crs_desc_t                   entry_desc_q      [QUEUE_DEPTH];
  logic      [     QIDX_W-1:0] soft_ack_entry;
  logic      [     QIDX_W-1:0] hdr_ack_entry;
  logic      [     QIDX_W-1:0] alloc_entry;
  logic      [     QIDX_W-1:0] hard_done_entry;

  assign soft_ack_entry  = soft_written_q.entry;
  assign hdr_ack_entry   = hdr_written_q.entry;
  assign alloc_entry     = front_queue_marks_q.eop_entry;
  assign hard_done_entry = hard_wait_entry_q[hard_wait_rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_open_q      <= '0;
      entry_claimed_q   <= '0;
      entry_merged_q    <= '0;
      entry_hard_done_q <= '0;
    end else begin
      if (soft_queue_claim_valid_q && entry_open_q[soft_queue_claim_entry_q]) begin
        entry_claimed_q[soft_queue_claim_entry_q] <= 1'b1;
      end
      if (hdr_queue_claim_valid_q && entry_open_q[hdr_queue_claim_entry_q]) begin
        entry_claimed_q[hdr_queue_claim_entry_q] <= 1'b1;
      end
      if (queue_soft_merge_ack_q) begin
        entry_merged_q[soft_ack_entry] <= 1'b1;
      end
      if (queue_hdr_merge_ack_q) begin
        entry_merged_q[hdr_ack_entry] <= 1'b1;
      end
      if (hard_leave) begin
        entry_hard_done_q[hard_done_entry] <= 1'b1;
      end
      if (out_queue_fetch_valid) begin
        entry_open_q[out_queue_fetch_entry] <= 1'b0;
      end
      for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
        if (alloc_slot[slot]) begin
          entry_open_q[alloc_entry+QIDX_W'(slot)]      <= 1'b1;
          entry_claimed_q[alloc_entry+QIDX_W'(slot)]   <= 1'b0;
          entry_merged_q[alloc_entry+QIDX_W'(slot)]    <= 1'b0;
          entry_hard_done_q[alloc_entry+QIDX_W'(slot)] <= 1'b0;
        end
      end
    end
  end

  // corrections from CORR_LIMIT on are cleared, except the bits of a header's count
  localparam int unsigned KeptW = CORR_LIMIT * $bits(crs_corr_t);
  localparam int unsigned CorrsW = CORR_MAX * $bits(crs_corr_t);

  function automatic crs_desc_t limited(input crs_desc_t desc);
    logic [DESC_USED_W-1:0] word;
    word = desc;
    for (int unsigned index = KeptW; index < CorrsW; index++) begin
      if (index < HDR_BITS_MAX || index >= HDR_BITS_MAX + CNT_W) begin
        word[index] = 1'b0;
      end
    end
    return crs_desc_t'(word);
  endfunction

  always_ff @(posedge clk) begin
    if (chien_queue_wr_valid_q && !entry_merged_q[chien_queue_wr_entry_q]) begin
      entry_desc_q[chien_queue_wr_entry_q] <= limited(chien_queue_wr_desc_q);
    end
    if (queue_soft_merge_ack_q) begin
      entry_desc_q[soft_ack_entry] <= limited(soft_written_q.desc);
    end
    if (queue_hdr_merge_ack_q) begin
      entry_desc_q[hdr_ack_entry] <= limited(hdr_written_q.desc);
    end
  end

  // a merge is written no later than the cycle of its entry's fetch
  logic soft_ack_open;
  logic hdr_ack_open;
  logic soft_ack_open_q;
  logic hdr_ack_open_q;

  assign soft_ack_open = entry_open_q[soft_sent_q.entry];
  assign hdr_ack_open  = entry_open_q[hdr_sent_q.entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_ack_open_q <= 1'b0;
      hdr_ack_open_q  <= 1'b0;
    end else begin
      soft_ack_open_q <= soft_ack_open;
      hdr_ack_open_q  <= hdr_ack_open;
    end
  end

  a_merge_before_fetch :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) queue_soft_merge_ack_q |-> soft_ack_open_q)
  else $error("merge into entry %0d acknowledged after its fetch", soft_ack_entry);

  a_hdr_merge_before_fetch :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) queue_hdr_merge_ack_q |-> hdr_ack_open_q)
  else $error("header merge into entry %0d acknowledged after its fetch", hdr_ack_entry);

  // fetch result from the records
  // The expected result is taken two cycles after the fetch, when every merge
  // written up to the fetch cycle has been acknowledged.
  logic      [       1:0]             expect_pipe_q;
  logic      [       1:0][QIDX_W-1:0] expect_entry_q;
  logic                               expect_valid_q;
  logic                               expect_known_q;
  logic                               expect_timeout_q;
  crs_desc_t                          expect_desc_q;
  logic      [QIDX_W-1:0]             expect_entry;

  assign expect_entry = expect_entry_q[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_pipe_q  <= '0;
      expect_valid_q <= 1'b0;
    end else begin
      expect_pipe_q  <= {expect_pipe_q[0], out_queue_fetch_valid};
      expect_valid_q <= expect_pipe_q[1];
    end
  end

  always_ff @(posedge clk) begin
    expect_entry_q <= {expect_entry_q[0], out_queue_fetch_entry};
    if (expect_pipe_q[1]) begin
      expect_known_q   <= entry_merged_q[expect_entry] || entry_hard_done_q[expect_entry];
      expect_timeout_q <= entry_claimed_q[expect_entry] && !entry_merged_q[expect_entry];
      expect_desc_q    <= entry_desc_q[expect_entry];
    end
  end

  a_fetch_last_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      expect_valid_q && expect_known_q |-> queue_out_fetch_desc_q == expect_desc_q)
  else $error("fetch returns a descriptor other than the last one written to its entry");

  a_fetch_timeout :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      expect_valid_q |-> queue_out_fetch_timeout_q == expect_timeout_q)
  else $error("timeout flag %0d, expected %0d", queue_out_fetch_timeout_q, expect_timeout_q);

  // cover points
  cp_merge_after_lock :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) queue_soft_merge_drop_q);

  // more corrections than an errors-only decode with flips can give
  cp_fetch_many_corrections :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      queue_out_fetch_valid_q && !queue_out_fetch_desc_q.fail &&
      (int'(queue_out_fetch_desc_q.ncorr) > T_MAX + ETA_MAX_ALL));

endmodule

bind crs_soft_queue crs_soft_queue_chk #(
    .CORR_LIMIT(CORR_LIMIT)
) u_crs_soft_queue_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .front_queue_marks_q      (front_queue_marks_q),
    .chien_queue_wr_valid_q   (chien_queue_wr_valid_q),
    .chien_queue_wr_entry_q   (chien_queue_wr_entry_q),
    .chien_queue_wr_desc_q    (chien_queue_wr_desc_q),
    .soft_queue_claim_valid_q (soft_queue_claim_valid_q),
    .soft_queue_claim_entry_q (soft_queue_claim_entry_q),
    .soft_queue_merge_valid_q (soft_queue_merge_valid_q),
    .soft_queue_merge_q       (soft_queue_merge_q),
    .queue_soft_merge_ack_q   (queue_soft_merge_ack_q),
    .queue_soft_merge_drop_q  (queue_soft_merge_drop_q),
    .hdr_queue_claim_valid_q  (hdr_queue_claim_valid_q),
    .hdr_queue_claim_entry_q  (hdr_queue_claim_entry_q),
    .hdr_queue_merge_valid_q  (hdr_queue_merge_valid_q),
    .hdr_queue_merge_q        (hdr_queue_merge_q),
    .queue_hdr_merge_ack_q    (queue_hdr_merge_ack_q),
    .queue_hdr_merge_drop_q   (queue_hdr_merge_drop_q),
    .out_queue_fetch_valid    (out_queue_fetch_valid),
    .out_queue_fetch_entry    (out_queue_fetch_entry),
    .queue_out_fetch_valid_q  (queue_out_fetch_valid_q),
    .queue_out_fetch_desc_q   (queue_out_fetch_desc_q),
    .queue_out_fetch_timeout_q(queue_out_fetch_timeout_q),
    .out_queue_probe_entry    (out_queue_probe_entry),
    .queue_out_probe_live     (queue_out_probe_live),
    .queue_out_probe_start_row(queue_out_probe_start_row),
    .queue_out_probe_ilv      (queue_out_probe_ilv),
    .alloc                    (alloc),
    .alloc_slot               (alloc_slot),
    .alloc_ilv                (alloc_ilv),
    .ilv_q                    (ilv_q),
    .live_q                   (live_q),
    .merged_q                 (merged_q),
    .start_row_q              (start_row_q),
    .probe_base_q             (probe_base_q),
    .probe_live_q             (probe_live_q),
    .probe_start_row_q        (probe_start_row_q),
    .kind_q                   (kind_q),
    .hard_hold_valid_q        (hard_hold_valid_q),
    .hard_leave               (hard_leave),
    .hard_go                  (hard_go),
    .hard_hold_entry_q        (hard_hold_entry_q),
    .hard_fifo_count_q        (hard_fifo_count_q),
    .merge_hold_valid_q       (merge_hold_valid_q),
    .merge_leave              (merge_leave),
    .merge_go                 (merge_go),
    .merge_hold_q             (merge_hold_q)
);
