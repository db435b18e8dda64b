module crs_chase_chk
  import crs_pkg::*;
#(
    parameter  int unsigned ETA_MAX    = 5,
    parameter  int unsigned FIFO_DEPTH = 32,
    parameter  int unsigned CONTEXTS   = 4,
    parameter  int unsigned LANES      = 8,
    // candidate of crs_chase_lanes: ok, an 8-bit score, the pattern
    localparam int unsigned CandW      = 1 + 8 + ETA_MAX,
    localparam int unsigned FifoCountW = $clog2(FIFO_DEPTH) + 1,
    localparam int unsigned CtxW       = $clog2(CONTEXTS),
    localparam int unsigned CntW       = CtxW + 1
) (
    input logic clk,
    // disable iff samples the asynchronous reset by design
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic                   chien_chase_valid_q,
    input logic      [QIDX_W-1:0] chien_chase_entry_q,
    // verilator lint_off UNUSEDSIGNAL
    // only the failure flag and profile are checked
    input crs_desc_t              chien_chase_desc_q,
    // verilator lint_on UNUSEDSIGNAL

    input logic              chase_queue_claim_valid_q,
    input logic [QIDX_W-1:0] chase_queue_claim_entry_q,
    input logic              chase_queue_merge_valid_q,
    input logic [QIDX_W-1:0] chase_queue_merge_entry_q,
    input logic              chase_queue_merge_rescued_q,
    input logic              chase_queue_merge_ers_used_q,
    input logic              queue_chase_merge_ack_q,
    input logic              queue_chase_merge_drop_q,
    input logic              delay_chase_rd_valid_q,

    // waiting syndromes and lists
    input logic                  syn_fifo_push,
    input logic                  lrs_fifo_push,
    input logic                  fifo_pop,
    input logic [FifoCountW-1:0] syn_count_q,
    input logic [FifoCountW-1:0] lrs_count_q,
    input logic                  hard_valid_s1,
    input logic [    QIDX_W-1:0] hard_entry_s1,
    input logic [    SLOT_W-1:0] hard_slot_s1,
    input logic [     ILV_W-1:0] hard_ilv_s1,
    input logic [    QIDX_W-1:0] syn_head_entry,
    input logic [    QIDX_W-1:0] lrs_head_entry,

    // contexts
    input logic            alloc,
    input logic            drop,
    input logic [CntW-1:0] alloc_cnt_q,
    input logic [CntW-1:0] pre_cnt_q,
    input logic [CntW-1:0] lane_cnt_q,
    input logic [CntW-1:0] done_cnt_q,
    input logic            win_done,
    input logic [CntW-1:0] closed_cnt_q,
    input logic [CntW-1:0] fill_cnt_q,

    // row reader, confidence store and lanes
    input logic                reader_busy,
    input logic                reader_start,
    input logic                row_start,
    input logic                row_start_sop,
    input logic                pass_grant,
    input logic [CONTEXTS-1:0] pass_stored,
    input logic [    CtxW-1:0] pass_slot,
    input logic                fill_busy,
    input logic [CONTEXTS-1:0] fill_ctx,
    input logic [         7:0] bm_valid,
    input logic [         7:0] lane_valid,
    input logic [         7:0] lane_erased,
    input logic [         1:0] reserved_q,
    input logic [         1:0] filled_q,
    input logic                bm_done,

    // winner stage
    input logic [1:0] result_count_q,
    input logic       result_push,
    input logic       errata_enter,
    input logic       errata_read_done,
    input logic       winner_resolve,
    input logic       winner_solved,
    input logic       winner_products,
    input logic       winner_solving,

    // candidate tree
    input logic                        lane_valid_first,
    input logic                        tree_valid_s1,
    input logic                        tree_valid_s2,
    input logic                        tree_valid_s3,
    input logic                        tree_first_s3,
    input logic [      7:0][CandW-1:0] lane_cand,
    input logic [      3:0][CandW-1:0] pair_s1,
    input logic [      1:0][CandW-1:0] quad_s2,
    input logic [CandW-1:0]            group_s3,
    input logic [CandW-1:0]            best_q
);

  // The first evaluation in Verilator can show a clock edge at time zero on the random initial
  // values, before the testbench drives any pin, so checks start after a reset seen later.
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    if (!rst_n && ($realtime > 0)) reset_seen <= 1'b1;
  end

  // waiting results
  syn_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      syn_fifo_push && !fifo_pop |-> int'(syn_count_q) < FIFO_DEPTH)
  else $error("syndrome queue overflow");

  lrs_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lrs_fifo_push && !fifo_pop |-> int'(lrs_count_q) < FIFO_DEPTH)
  else $error("least-reliable list queue overflow");

  fifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fifo_pop |-> (syn_count_q != '0) && (lrs_count_q != '0))
  else $error("hard result without syndromes or list");

  head_entries :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      hard_valid_s1 |-> (syn_head_entry == hard_entry_s1) && (lrs_head_entry == hard_entry_s1))
  else
    $error(
        "hard result for entry %0d meets syndromes of %0d and list of %0d",
        hard_entry_s1,
        syn_head_entry,
        lrs_head_entry
    );

  // context accounting
  logic [CntW-1:0] busy;

  assign busy = alloc_cnt_q - done_cnt_q;

  context_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(busy) <= CONTEXTS);

  stage_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (CntW'(lane_cnt_q - done_cnt_q) <= CntW'(pre_cnt_q - done_cnt_q)) &&
      (CntW'(pre_cnt_q - done_cnt_q) <= busy));

  fill_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (CntW'(fill_cnt_q - done_cnt_q) <= CntW'(closed_cnt_q - done_cnt_q)) &&
      (CntW'(closed_cnt_q - done_cnt_q) <= busy));

  pass_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pass_grant |-> pass_stored[pass_slot])
  else $error("lane pass over context %0d before its confidences are stored", pass_slot);

  pass_not_filling :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pass_grant |-> !(fill_busy && fill_ctx[pass_slot]));

  alloc_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(alloc && drop));

  claim_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      chase_queue_claim_valid_q |-> $past(
      alloc || drop
  ));

  // every claimed entry is merged at most once, and only after its claim
  logic [QUEUE_DEPTH-1:0] claimed_q;
  logic                   merge_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claimed_q    <= '0;
      merge_open_q <= 1'b0;
    end else begin
      if (chase_queue_merge_valid_q) begin
        claimed_q[chase_queue_merge_entry_q] <= 1'b0;
      end
      if (chase_queue_claim_valid_q) begin
        claimed_q[chase_queue_claim_entry_q] <= 1'b1;
      end
      if (chase_queue_merge_valid_q) begin
        merge_open_q <= 1'b1;
      end else if (queue_chase_merge_ack_q || queue_chase_merge_drop_q) begin
        merge_open_q <= 1'b0;
      end
    end
  end

  merge_claimed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      chase_queue_merge_valid_q |-> claimed_q[chase_queue_merge_entry_q])
  else $error("merge for entry %0d, which holds no claim", chase_queue_merge_entry_q);

  // soft decoding only of failed hard decodes
  logic [QUEUE_DEPTH-1:0] hard_failed_q;
  logic [QUEUE_DEPTH-1:0] soft_allowed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hard_failed_q  <= '0;
      soft_allowed_q <= '0;
    end else if (chien_chase_valid_q) begin
      hard_failed_q[chien_chase_entry_q] <= chien_chase_desc_q.fail;
      soft_allowed_q[chien_chase_entry_q] <= chien_chase_desc_q.prof.soft_en &&
          (chien_chase_desc_q.prof.eta != '0);
    end
  end

  claim_hard_failed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      chase_queue_claim_valid_q |->
      hard_failed_q[chase_queue_claim_entry_q] && soft_allowed_q[chase_queue_claim_entry_q])
  else
    $error(
        "claim of entry %0d, whose hard decode did not fail with soft decoding on",
        chase_queue_claim_entry_q
    );

  merge_hard_failed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      chase_queue_merge_valid_q |-> hard_failed_q[chase_queue_merge_entry_q])
  else $error("merge into entry %0d, whose hard decode succeeded", chase_queue_merge_entry_q);

  merge_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      chase_queue_merge_valid_q |-> !merge_open_q);

  answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (queue_chase_merge_ack_q || queue_chase_merge_drop_q) |-> merge_open_q);

  one_merge_per_context :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      win_done |-> merge_open_q && (queue_chase_merge_ack_q || queue_chase_merge_drop_q));

  // read port and row reader
  return_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      delay_chase_rd_valid_q |=> !delay_chase_rd_valid_q);

  reader_idle_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      reader_start |-> !reader_busy);

  start_row_marked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) row_start |-> row_start_sop)
  else $error("start row of a codeword carries no start mark");

  // solver lanes run in lockstep and every result has a reserved slot
  // The lanes above LANES are tied off, so only the built ones are compared.
  lockstep_solvers :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (bm_valid[LANES-1:0] == '0) || (bm_valid[LANES-1:0] == '1));

  lockstep_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (lane_valid[LANES-1:0] == '0) || (lane_valid[LANES-1:0] == '1));

  slot_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) reserved_q <= 2);

  result_slots :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      bm_done |-> (2'(filled_q[0]) + 2'(filled_q[1]) < reserved_q));

  // winner stage: two results at most wait for the check, the walk takes its locator from the
  // solver only after the previous walk has ended, and a winner's evaluator and errata locator
  // replace the single copy only when no position in the error-value pipeline has a Horner
  // stage left to read it. A position enters with errata_enter and has read both polynomials
  // for the last time in the cycle before it shows errata_read_done. The new copy is seen from
  // the cycle after winner_products, so no position may be reading then.
  logic [5:0] errata_reading_q;
  logic [5:0] errata_reading;

  assign errata_reading = errata_reading_q + 6'(errata_enter) - 6'(errata_read_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      errata_reading_q <= '0;
    end else begin
      errata_reading_q <= errata_reading;
    end
  end

  result_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      result_push |-> (result_count_q < 2'd2));

  locator_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      winner_solved |-> winner_solving);

  products_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      winner_products |=> (errata_reading == '0));

  // cover points
  function automatic logic tie(input logic [CandW-1:0] first, input logic [CandW-1:0] second);
    return first[CandW-1] && second[CandW-1] && (first[CandW-2-:8] == second[CandW-2-:8]);
  endfunction

  logic score_tie;
  logic ctxs_full_q;

  always_comb begin
    score_tie = tree_valid_s3 && !tree_first_s3 && tie(best_q, group_s3);
    score_tie |= tree_valid_s2 && tie(quad_s2[0], quad_s2[1]);
    score_tie |= tree_valid_s1 && (tie(pair_s1[0], pair_s1[1]) || tie(pair_s1[2], pair_s1[3]));
    for (int unsigned pair = 0; pair < 4; pair++) begin
      score_tie |= lane_valid_first && tie(lane_cand[2*pair], lane_cand[2*pair+1]);
    end
  end

  // sampled without reset so that it still shows the contexts of the cycle before rst_n fell
  always_ff @(posedge clk) begin
    ctxs_full_q <= (int'(busy) == CONTEXTS);
  end

  // contexts taken by the codewords of one block so far
  logic [SLOT_W:0] block_taken_q;
  logic [SLOT_W:0] block_taken_before;

  assign block_taken_before = (hard_slot_s1 == '0) ? '0 : block_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_taken_q <= '0;
    end else if (hard_valid_s1) begin
      block_taken_q <= block_taken_before + (SLOT_W + 1)'(alloc);
    end
  end

  cp_equal_scores :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) score_tie);

  cp_block_four_taken :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      hard_valid_s1 && alloc && (hard_ilv_s1 == ILV_W'(2)) && (hard_slot_s1 == SLOT_W'(3)) &&
      (block_taken_before == (SLOT_W + 1)'(3)));

  cp_winner_behind_errata :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      winner_resolve && (errata_reading != '0));

  cp_rescue_with_erasures :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      chase_queue_merge_valid_q && chase_queue_merge_rescued_q && chase_queue_merge_ers_used_q);

  cp_lane_erased_root :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lane_valid[0] && (lane_erased != '0));

  cp_reset_full_queue :
  cover property (@(posedge clk) reset_seen && !rst_n && ctxs_full_q);

endmodule

bind crs_chase crs_chase_chk #(
    .ETA_MAX   (ETA_MAX),
    .FIFO_DEPTH(FIFO_DEPTH),
    .CONTEXTS  (CONTEXTS),
    .LANES     (LANES)
) u_crs_chase_chk (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .chien_chase_valid_q         (chien_chase_valid_q),
    .chien_chase_entry_q         (chien_chase_entry_q),
    .chien_chase_desc_q          (chien_chase_desc_q),
    .chase_queue_claim_valid_q   (chase_queue_claim_valid_q),
    .chase_queue_claim_entry_q   (chase_queue_claim_entry_q),
    .chase_queue_merge_valid_q   (chase_queue_merge_valid_q),
    .chase_queue_merge_entry_q   (chase_queue_merge_q.entry),
    .chase_queue_merge_rescued_q (chase_queue_merge_q.desc.rescued),
    .chase_queue_merge_ers_used_q(chase_queue_merge_q.desc.ers.used),
    .queue_chase_merge_ack_q     (queue_chase_merge_ack_q),
    .queue_chase_merge_drop_q    (queue_chase_merge_drop_q),
    .delay_chase_rd_valid_q      (delay_chase_rd_valid_q),
    .syn_fifo_push               (syn_fifo_push),
    .lrs_fifo_push               (lrs_fifo_push),
    .fifo_pop                    (fifo_pop),
    .syn_count_q                 (syn_count_q),
    .lrs_count_q                 (lrs_count_q),
    .hard_valid_s1               (hard_valid_s1),
    .hard_entry_s1               (hard_entry_s1),
    .hard_slot_s1                (head_ctx.slot),
    .hard_ilv_s1                 (head_ctx.prof.ilv),
    .syn_head_entry              (head_ctx.entry),
    .lrs_head_entry              (lrs_head.entry),
    .alloc                       (alloc),
    .drop                        (drop),
    .alloc_cnt_q                 (alloc_cnt_q),
    .pre_cnt_q                   (pre_cnt_q),
    .lane_cnt_q                  (lane_cnt_q),
    .done_cnt_q                  (done_cnt_q),
    .win_done                    (win_done),
    .closed_cnt_q                (closed_cnt_q),
    .fill_cnt_q                  (fill_cnt_q),
    .reader_busy                 (reader_busy),
    .reader_start                (fill_start),
    .row_start                   (u_rows.row_start),
    .row_start_sop               (u_rows.row_side.sop),
    .pass_grant                  (pass_grant),
    .pass_stored                 (ctx_stored_q),
    .pass_slot                   (pass_slot),
    .fill_busy                   (fill_busy_q),
    .fill_ctx                    (fill_ctx_q),
    .bm_valid                    (u_lanes.bm_valid),
    .lane_valid                  (u_lanes.lane_valid),
    .lane_erased                 (u_lanes.lane_erased),
    .reserved_q                  (u_lanes.reserved_q),
    .filled_q                    (u_lanes.filled_q),
    .bm_done                     (u_lanes.bm_done),
    .result_count_q              (u_win.results),
    .result_push                 (u_win.value_marker),
    .errata_enter                (u_win.event_valid_q),
    .errata_read_done            (u_win.u_forney.last_token.valid),
    .winner_resolve              (u_win.resolve),
    .winner_solved               (u_win.solved),
    .winner_products             (u_win.products_done),
    .winner_solving              (u_win.state_q == 2'd1),
    .lane_valid_first            (u_lanes.lane_valid[0]),
    .tree_valid_s1               (u_lanes.tree_valid_s1),
    .tree_valid_s2               (u_lanes.tree_valid_s2),
    .tree_valid_s3               (u_lanes.tree_valid_s3),
    .tree_first_s3               (u_lanes.tree_tag_s3.first),
    .lane_cand                   (u_lanes.lane_cand),
    .pair_s1                     (u_lanes.pair_s1),
    .quad_s2                     (u_lanes.quad_s2),
    .group_s3                    (u_lanes.group_s3),
    .best_q                      (u_lanes.best_q)
);
