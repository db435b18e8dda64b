module crs_chien_forney_chk
  import crs_pkg::*;
#(
    parameter  int unsigned BEAT_SYMS      = 48,
    parameter  int unsigned T_LIMIT        = T_MAX,
    parameter  int unsigned REPLAY_LATENCY = HARD_LATENCY,
    parameter  int unsigned TAGS           = 16,
    parameter  int unsigned PICKS          = 2,
    localparam int unsigned SplitW         = $clog2(BEAT_SYMS + 1),
    localparam int unsigned BlockRootsW    = $clog2(2 * ILV_MAX * T_LIMIT),
    localparam int unsigned BankW          = $clog2(BEAT_SYMS),
    localparam int unsigned RootDepthW     = (BlockRootsW > BankW) ? BlockRootsW : BankW + 1,
    localparam int unsigned TagBits        = $clog2(TAGS),
    localparam int unsigned EndCountW      = TagBits + 1,
    localparam int unsigned ResultDepth    = REPLAY_LATENCY / CW_MIN_CYCLES + 2,
    localparam int unsigned ResultCountW   = $clog2(ResultDepth + 1),
    localparam int unsigned HeadCountW     = $clog2(ILV_MAX + 1)
) (
    input logic clk,
    // disable iff samples the asynchronous reset by design
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic                    bm_chien_valid_q,
    input logic          [T_W-1:0] bm_chien_len_q,
    // verilator lint_off UNUSEDSIGNAL
    // only the entry of a result and some descriptor fields are checked
    input crs_hard_ctx_t           bm_chien_ctx_q,

    input logic                   chien_queue_wr_valid_q,
    input logic      [QIDX_W-1:0] chien_queue_wr_entry_q,
    input crs_desc_t              chien_queue_wr_desc_q,
    // verilator lint_on UNUSEDSIGNAL

    input logic                    lookup_sop,
    input logic                    result_push,
    input logic                    result_pop,
    input logic [ResultCountW-1:0] result_count_q,
    input logic [      SLOT_W-1:0] result_slot,
    input logic [  HeadCountW-1:0] head_fill,
    input logic                    head_valid,
    input logic                    head_pop,

    input logic valid_s0,
    input logic sop_s0,
    input logic eop_s0,
    input logic abort_s0,
    input logic active_valid_q,

    input logic                row_live_s4,
    input logic [  SplitW-1:0] row_count_s4,
    input logic [RootDepthW:0] root_count_q,
    input logic [  SplitW-1:0] root_push_count,

    input logic [EndCountW-1:0] end_push_count,
    input logic                 end_pop,
    input logic [EndCountW-1:0] end_count_q,

    input logic                            ctx_wr,
    input logic [TagBits-1:0]              ctx_tag,
    input logic [  ILV_W-1:0]              ctx_ilv,
    input logic [   TAGS-1:0][      T_W:0] landed_q,
    input logic [  PICKS-1:0]              land_valid,
    input logic [  PICKS-1:0][TagBits-1:0] land_tag,
    input logic                            emit,
    input logic [TagBits-1:0]              emit_tag,
    input logic                            emit_prefail,
    input logic [      T_W:0]              emit_roots,
    input logic [    T_W-1:0]              emit_deg
);

  // The first evaluation in Verilator can show a clock edge at time zero on the random initial
  // values, before the testbench drives any pin, so checks start after a reset seen later.
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    if (!rst_n && ($realtime > 0)) reset_seen <= 1'b1;
  end

  localparam int unsigned RootDepth = 1 << RootDepthW;
  localparam int unsigned EndDepth = TAGS;
  localparam int unsigned PendingDepth = 32;

  // solver result spacing
  logic [7:0] since_result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_result_q <= '1;
    end else if (bm_chien_valid_q) begin
      since_result_q <= '0;
    end else if (since_result_q != '1) begin
      since_result_q <= since_result_q + 8'd1;
    end
  end

  result_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      bm_chien_valid_q |-> since_result_q >= 8'(CW_MIN_CYCLES - 1));

  // the start row of a result is still in the ring
  result_start_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      bm_chien_valid_q |-> lookup_sop);

  // waiting results
  result_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      result_push |-> result_count_q < ResultCountW'(ResultDepth));

  // the codewords of a block reach the head in slot order
  result_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      result_pop |-> HeadCountW'(result_slot) == head_fill);

  result_fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      result_pop |-> result_count_q != '0);

  // a result is taken before its start row is replayed
  logic [7:0] head_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_age_q <= '0;
    end else if (!head_valid || head_pop) begin
      head_age_q <= '0;
    end else if (head_age_q != '1) begin
      head_age_q <= head_age_q + 8'd1;
    end
  end

  head_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      head_age_q < 8'(REPLAY_LATENCY));

  // a codeword with a result ends normally
  active_not_aborted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      active_valid_q && (abort_s0 || sop_s0) |-> eop_s0 && valid_s0);

  // root queue
  row_roots_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      row_live_s4 |-> row_count_s4 <= SplitW'(BEAT_SYMS));

  root_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      32'(root_count_q) + 32'(root_push_count) <= RootDepth);

  // ended codewords
  end_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      32'(end_count_q) + 32'(end_push_count) <= EndDepth);

  end_fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      end_pop |-> end_count_q != '0);

  // correction slots
  for (genvar tag = 0; tag < TAGS; tag++) begin : g_tag
    landed_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        landed_q[tag] <= (T_W + 1)'(T_LIMIT));
  end

  // a block takes tags whose codewords have left
  for (genvar slot = 0; slot < ILV_MAX; slot++) begin : g_ctx_slot
    tag_free_on_open :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ctx_wr && (slot < ilv_depth(
        ctx_ilv
    )) |-> landed_q[ctx_tag+TagBits'(slot)] == '0);
  end

  for (genvar slot = 0; slot < PICKS; slot++) begin : g_slot
    tag_free_on_emit :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        emit && land_valid[slot] |-> land_tag[slot] != emit_tag);
  end

  // one write per result, in result order
  logic [PendingDepth-1:0][QIDX_W-1:0] pending_entry_q;
  logic [4:0] pending_wr_q;
  logic [4:0] pending_rd_q;
  logic [5:0] pending_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_wr_q    <= '0;
      pending_rd_q    <= '0;
      pending_count_q <= '0;
    end else begin
      pending_wr_q <= pending_wr_q + 5'(bm_chien_valid_q);
      pending_rd_q <= pending_rd_q + 5'(chien_queue_wr_valid_q);
      pending_count_q <= pending_count_q + 6'(bm_chien_valid_q) - 6'(chien_queue_wr_valid_q);
    end
  end

  always_ff @(posedge clk) begin
    if (bm_chien_valid_q) begin
      pending_entry_q[pending_wr_q] <= bm_chien_ctx_q.entry;
    end
  end

  pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pending_count_q < 6'(PendingDepth));

  write_has_result :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      chien_queue_wr_valid_q |-> pending_count_q != '0);

  write_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      chien_queue_wr_valid_q |-> chien_queue_wr_entry_q == pending_entry_q[pending_rd_q]);

  // descriptor fields
  fail_without_corrections :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      chien_queue_wr_valid_q && chien_queue_wr_desc_q.fail |-> chien_queue_wr_desc_q.ncorr == '0);

  corrections_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      chien_queue_wr_valid_q |-> chien_queue_wr_desc_q.ncorr <= CORR_CNT_W'(T_LIMIT));

  hard_only :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      chien_queue_wr_valid_q |-> !chien_queue_wr_desc_q.rescued && !chien_queue_wr_desc_q.lowconf);

  // cover points
  cp_t_errors :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      chien_queue_wr_valid_q && !chien_queue_wr_desc_q.fail &&
      (chien_queue_wr_desc_q.ncorr == chien_queue_wr_desc_q.prof.t));

  cp_t_plus_one_errors :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      bm_chien_valid_q && (bm_chien_len_q == bm_chien_ctx_q.prof.t + 1'b1));

  // a locator of degree t or less that has fewer roots than its degree below n
  cp_root_past_n :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      emit && !emit_prefail && (emit_roots < {1'b0, emit_deg}));

endmodule

bind crs_chien_forney crs_chien_forney_chk #(
    .BEAT_SYMS     (BEAT_SYMS),
    .T_LIMIT       (T_LIMIT),
    .REPLAY_LATENCY(REPLAY_LATENCY),
    .TAGS          (TAGS),
    .PICKS         (PICKS)
) u_crs_chien_forney_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .bm_chien_valid_q      (bm_chien_valid_q),
    .bm_chien_len_q        (bm_chien_len_q),
    .bm_chien_ctx_q        (bm_chien_ctx_q),
    .chien_queue_wr_valid_q(chien_queue_wr_valid_q),
    .chien_queue_wr_entry_q(chien_queue_wr_entry_q),
    .chien_queue_wr_desc_q (chien_queue_wr_desc_q),
    .lookup_sop            (u_replay.ring_sop_q[u_replay.lookup_addr]),
    .result_push           (u_start.fifo_push),
    .result_pop            (u_start.fifo_pop),
    .result_count_q        (u_start.fifo_count_q),
    .result_slot           (u_start.fifo_head.ctx.slot),
    .head_fill             (u_start.head_fill),
    .head_valid            (head_valid),
    .head_pop              (head_pop),
    .valid_s0              (valid_s0),
    .sop_s0                (sop_s0),
    .eop_s0                (eop_s0),
    .abort_s0              (abort_s0),
    .active_valid_q        (active_valid_q),
    .row_live_s4           (u_compact.live_s4),
    .row_count_s4          (u_compact.count),
    .root_count_q          (u_roots.count_q),
    .root_push_count       (u_roots.push_count),
    .end_push_count        (u_desc.end_push_count),
    .end_pop               (u_desc.end_pop),
    .end_count_q           (u_desc.end_count_q),
    .ctx_wr                (u_desc.in_ctx_wr),
    .ctx_tag               (u_desc.in_ctx_tag),
    .ctx_ilv               (u_desc.in_ctx_ilv),
    .landed_q              (u_desc.landed_q),
    .land_valid            (u_desc.in_valid),
    .land_tag              (u_desc.in_tag),
    .emit                  (u_desc.emit),
    .emit_tag              (u_desc.emit_tag),
    .emit_prefail          (u_desc.emit_ctx.prefail),
    .emit_roots            (u_desc.end_head.roots),
    .emit_deg              (u_desc.emit_ctx.deg)
);
