module crs_chien_forney_chk
  import crs_pkg::*;
#(
    parameter  int unsigned BEAT_SYMS      = 48,
    parameter  int unsigned T_LIMIT        = T_MAX,
    parameter  int unsigned REPLAY_LATENCY = HARD_LATENCY,
    parameter  int unsigned TAGS           = 16,
    parameter  int unsigned GF_M           = 10,
    parameter  int unsigned POINTS         = 3,
    parameter  int unsigned SEARCH_DEPTH   = 32,
    localparam int unsigned SplitW         = $clog2(BEAT_SYMS + 1),
    localparam int unsigned BlockRootsW    = $clog2(2 * ILV_MAX * T_LIMIT),
    localparam int unsigned BankW          = $clog2(BEAT_SYMS),
    localparam int unsigned RootDepthW     = (BlockRootsW > BankW) ? BlockRootsW : BankW + 1,
    localparam int unsigned TagBits        = $clog2(TAGS),
    localparam int unsigned EndCountW      = TagBits + 1,
    localparam int unsigned ResultDepth    = REPLAY_LATENCY / CW_MIN_CYCLES + 2,
    localparam int unsigned ResultCountW   = $clog2(ResultDepth + 1),
    localparam int unsigned HeadCountW     = $clog2(ILV_MAX + 1),
    localparam int unsigned SearchCountW   = $clog2(SEARCH_DEPTH) + 1
) (
    input logic clk,
    // disable iff samples the asynchronous reset by design
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic                   keq_chien_valid_q,
    input logic         [T_W-1:0] keq_chien_len_q,
    // verilator lint_off UNUSEDSIGNAL
    // only the entry of a result, its erasures and some descriptor fields are checked
    input crs_ers_ctx_t           keq_chien_ctx_q,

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

    input logic                      ctx_wr,
    input logic [TagBits-1:0]        ctx_tag,
    input logic [  ILV_W-1:0]        ctx_ilv,
    input logic [   TAGS-1:0]        busy_q,
    input logic [   TAGS-1:0][T_W:0] landed_q,
    input logic                      send_end,
    input logic [TagBits-1:0]        send_tag,
    input logic [TagBits-1:0]        end_tag,
    input logic                      send_prefail,
    input logic [      T_W:0]        send_roots,
    input logic [    T_W-1:0]        send_deg,

    // verilator lint_off UNUSEDSIGNAL
    // the root search flags and the entry are compared, the other errata flags are not
    input logic                                          value_cw_valid,
    input crs_errata_fail_t                              value_cw_fail,
    input logic             [      QIDX_W-1:0]           value_cw_entry,
    input logic             [      POINTS-1:0]           value_valid,
    input logic             [      POINTS-1:0]           value_erased,
    input logic             [      POINTS-1:0][GF_M-1:0] value,
    input logic                                          search_push,
    input logic             [SearchCountW-1:0]           search_count_q,
    input logic             [      QIDX_W-1:0]           search_entry,
    input logic                                          search_fail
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

  localparam int unsigned RootDepth = 1 << RootDepthW;
  localparam int unsigned EndDepth = TAGS;
  localparam int unsigned PendingDepth = 32;

  // solver result spacing
  logic [7:0] since_result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_result_q <= '1;
    end else if (keq_chien_valid_q) begin
      since_result_q <= '0;
    end else if (since_result_q != '1) begin
      since_result_q <= since_result_q + 8'd1;
    end
  end

  result_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      keq_chien_valid_q |-> since_result_q >= 8'(CW_MIN_CYCLES - 1));

  // the start row of a result is still in the ring
  result_start_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      keq_chien_valid_q |-> lookup_sop);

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

  // root slots
  for (genvar tag = 0; tag < TAGS; tag++) begin : g_tag
    landed_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        landed_q[tag] <= (T_W + 1)'(T_LIMIT));
  end

  // a block takes tags whose codewords have sent their roots
  for (genvar slot = 0; slot < ILV_MAX; slot++) begin : g_ctx_slot
    tag_free_on_open :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ctx_wr && (slot < ilv_depth(
        ctx_ilv
    )) |-> !busy_q[ctx_tag+TagBits'(slot)]);
  end

  // ended codewords leave in the order of their tags
  end_in_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      end_count_q != '0 |-> end_tag == send_tag);

  // root search outcomes meet the errata flags of the same codeword
  search_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      search_push |-> search_count_q < SearchCountW'(SEARCH_DEPTH) || value_cw_valid);

  search_before_values :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      value_cw_valid |-> search_count_q != '0);

  search_same_codeword :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      value_cw_valid |-> search_entry == value_cw_entry);

  // Erasures in use are distinct symbols of the codeword, so their locators differ: runs
  // inside n that do not overlap and whose lengths add up to rho.
  logic [ERS_CNT_W+2:0] ers_total;
  logic                 ers_inside;
  logic                 ers_apart;

  always_comb begin
    ers_total  = '0;
    ers_inside = 1'b1;
    ers_apart  = 1'b1;
    for (int unsigned run = 0; run < ERS_RUNS; run++) begin
      ers_total = ers_total + (ERS_CNT_W + 3)'(keq_chien_ctx_q.ers.runs[run].len);
      if (keq_chien_ctx_q.ers.runs[run].len != '0) begin
        if (32'(keq_chien_ctx_q.ers.runs[run].start) + 32'(keq_chien_ctx_q.ers.runs[run].len)
            > 32'(keq_chien_ctx_q.hard.prof.n)) begin
          ers_inside = 1'b0;
        end
        for (int unsigned other = 0; other < ERS_RUNS; other++) begin
          if (other != run && keq_chien_ctx_q.ers.runs[other].len != '0
              && keq_chien_ctx_q.ers.runs[other].start >= keq_chien_ctx_q.ers.runs[run].start
              && 32'(keq_chien_ctx_q.ers.runs[other].start) < 32'(keq_chien_ctx_q.ers.runs[run].start)
              + 32'(keq_chien_ctx_q.ers.runs[run].len)) begin
            ers_apart = 1'b0;
          end
        end
      end
    end
  end

  erasures_distinct :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      keq_chien_valid_q && keq_chien_ctx_q.flags.used |->
      ers_inside && ers_apart && (ers_total == (ERS_CNT_W + 3)'(keq_chien_ctx_q.ers.rho)));

  erasures_unused_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      keq_chien_valid_q && !keq_chien_ctx_q.flags.used |-> keq_chien_ctx_q.ers == '0);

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
      pending_wr_q <= pending_wr_q + 5'(keq_chien_valid_q);
      pending_rd_q <= pending_rd_q + 5'(chien_queue_wr_valid_q);
      pending_count_q <= pending_count_q + 6'(keq_chien_valid_q) - 6'(chien_queue_wr_valid_q);
    end
  end

  always_ff @(posedge clk) begin
    if (keq_chien_valid_q) begin
      pending_entry_q[pending_wr_q] <= keq_chien_ctx_q.hard.entry;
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
      chien_queue_wr_valid_q |-> chien_queue_wr_desc_q.ncorr <= CORR_CNT_W'(2 * T_LIMIT));

  // writes keep a free cycle between them
  write_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      chien_queue_wr_valid_q |=> !chien_queue_wr_valid_q);

  hard_only :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      chien_queue_wr_valid_q |-> !chien_queue_wr_desc_q.rescued && !chien_queue_wr_desc_q.lowconf);

  // cover points
  logic [POINTS-1:0] zero_values;

  always_comb begin
    for (int unsigned point = 0; point < POINTS; point++) begin
      zero_values[point] = value[point] == '0;
    end
  end

  cp_t_errors :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      chien_queue_wr_valid_q && !chien_queue_wr_desc_q.fail &&
      (chien_queue_wr_desc_q.ncorr == CORR_CNT_W'(chien_queue_wr_desc_q.prof.t)));

  cp_t_plus_one_errors :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      keq_chien_valid_q && (keq_chien_len_q == keq_chien_ctx_q.hard.prof.t + 1'b1));

  // a locator within the bound that has fewer roots than its degree below n
  cp_root_past_n :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      send_end && !send_prefail && (send_roots < {1'b0, send_deg}));

  cp_root_on_erasure :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      value_cw_valid && value_cw_fail.root_erased && !search_fail);

  cp_zero_erasure_value :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      |(value_valid & value_erased & zero_values));

  cp_rho_two_t :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      keq_chien_valid_q && keq_chien_ctx_q.flags.used &&
      (keq_chien_ctx_q.ers.rho == {keq_chien_ctx_q.hard.prof.t, 1'b0}));

endmodule

bind crs_chien_forney crs_chien_forney_chk #(
    .BEAT_SYMS     (BEAT_SYMS),
    .T_LIMIT       (T_LIMIT),
    .REPLAY_LATENCY(REPLAY_LATENCY),
    .TAGS          (TAGS),
    .GF_M          (GF_M),
    .POINTS        (Points),
    .SEARCH_DEPTH  (ErrataSlots)
) u_crs_chien_forney_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .keq_chien_valid_q     (keq_chien_valid_q),
    .keq_chien_len_q       (keq_chien_len_q),
    .keq_chien_ctx_q       (keq_chien_ctx_q),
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
    .end_push_count        (u_roots.end_push_count),
    .end_pop               (u_roots.end_pop),
    .end_count_q           (u_roots.end_count_q),
    .ctx_wr                (u_roots.in_ctx_wr),
    .ctx_tag               (u_roots.in_ctx_tag),
    .ctx_ilv               (u_roots.in_ctx_ilv),
    .busy_q                (u_roots.busy_q),
    .landed_q              (u_roots.landed_q),
    .send_end              (u_roots.send_end),
    .send_tag              (u_roots.send_tag),
    .end_tag               (u_roots.end_head.tag),
    .send_prefail          (u_roots.send_ctx.prefail),
    .send_roots            (u_roots.end_head.roots),
    .send_deg              (u_roots.send_ctx.deg),
    .value_cw_valid        (value_cw_valid),
    .value_cw_fail         (value_cw_fail),
    .value_cw_entry        (value_cw_ctx.entry),
    .value_valid           (value_valid),
    .value_erased          (value_erased),
    .value                 (value),
    .search_push           (u_desc.in_end_valid),
    .search_count_q        (u_desc.search_count_q),
    .search_entry          (u_desc.search_head.entry),
    .search_fail           (u_desc.search_head.fail)
);
