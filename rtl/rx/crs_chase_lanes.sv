module crs_chase_lanes
  import crs_pkg::*;
#(
    parameter  int unsigned GF_M      = 10,
    parameter  int unsigned GF_POLY   = 32'h409,
    parameter  int unsigned BEAT_SYMS = 48,
    parameter  int unsigned ETA_MAX   = 5,
    parameter  int unsigned CTXS      = 4,
    parameter  int unsigned SCORE_W   = 8,
    parameter  int unsigned LANES     = 8,
    parameter  int unsigned PAR       = PAR_MAX,
    localparam int unsigned CtxW      = $clog2(CTXS),
    localparam int unsigned CntW      = CtxW + 1,
    localparam int unsigned BaseW     = N_W + 1
) (
    input logic clk,
    input logic rst_n,

    // contexts ready for the lanes, and the one whose groups are being issued
    input logic [CntW-1:0] in_pre_cnt,
    output logic [CtxW-1:0] out_issue_slot,
    input logic [PAR-1:0][GF_M-1:0] in_issue_syn,
    input logic [ETA_MAX-1:0][PAR-1:0][GF_M-1:0] in_issue_contrib,

    // per-context profile and least-reliable symbols
    input logic         [CTXS-1:0][      T_W-1:0]             in_ctx_t,
    input logic         [CTXS-1:0][ERS_CNT_W-1:0]             in_ctx_rho,
    input crs_ers_run_t [CTXS-1:0][ ERS_RUNS-1:0]             in_ctx_runs,
    input logic         [CTXS-1:0][    ETA_W-1:0]             in_ctx_eta,
    input logic         [CTXS-1:0][  ETA_MAX-1:0][ BaseW-1:0] in_ctx_pos,
    input logic         [CTXS-1:0][  ETA_MAX-1:0][CONF_W-1:0] in_ctx_conf,
    input logic         [CTXS-1:0]                            in_ctx_stored,

    // confidence rows
    output logic                        out_pass_req,
    input  logic                        in_pass_grant,
    output logic [            CtxW-1:0] out_pass_slot,
    input  logic                        in_row_valid,
    input  logic                        in_row_first,
    input  logic                        in_row_last,
    input  logic [BEAT_SYMS*CONF_W-1:0] in_row_conf,
    input  logic [       BEAT_SYMS-1:0] in_row_mask,
    input  logic [           BaseW-1:0] in_row_base,

    // best candidate of each context, in context order
    output logic               out_done_q,
    output logic [   CtxW-1:0] out_done_slot_q,
    output logic               out_done_ok_q,
    output logic [ETA_MAX-1:0] out_done_pattern_q
);

  localparam int unsigned W = BEAT_SYMS;
  localparam int unsigned Lanes = 8;
  localparam int unsigned LaneBits = 3;
  localparam int unsigned Patterns = (1 << ETA_MAX) - 1;
  localparam int unsigned Groups = (Patterns + Lanes - 1) / Lanes;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned PatW = ETA_MAX;
  localparam int unsigned FullPatW = GroupW + LaneBits + 1;
  localparam int unsigned FlipW = CONF_W + $clog2(ETA_MAX + 1);
  localparam int unsigned TLimit = PAR / 2;
  localparam int unsigned BmGap = TLimit;
  localparam int unsigned GapW = $clog2(BmGap + 1);

  typedef logic [GF_M-1:0] sym_t;
  typedef sym_t [PAR-1:0] syn_t;
  typedef sym_t [TLimit:0] poly_t;

  typedef struct packed {
    logic [CtxW-1:0]   slot;
    logic [GroupW-1:0] group;
    logic              first;
    logic              last;
  } tag_t;

  typedef struct packed {
    logic               ok;
    logic [SCORE_W-1:0] score;
    logic [PatW-1:0]    pattern;
  } cand_t;

  // the lower-numbered pattern comes first and wins a tie
  function automatic cand_t pick(input cand_t first, input cand_t second);
    if (first.ok && (!second.ok || (first.score <= second.score))) begin
      return first;
    end
    return second;
  endfunction

  function automatic logic [FullPatW-1:0] lane_pattern(input logic [GroupW-1:0] group,
                                                       input logic [LaneBits-1:0] lane);
    return FullPatW'({group, lane}) + FullPatW'(1);
  endfunction

  // issue cursor and a two-entry queue of solver results, reserved at issue
  logic [  CntW-1:0] issue_cnt_q;
  logic [GroupW-1:0] issue_group_q;
  logic [  GapW-1:0] gap_q;
  logic [       1:0] reserved_q;
  logic              reserve_ptr_q;
  logic              fill_ptr_q;
  logic              head_ptr_q;
  logic [       1:0] filled_q;
  tag_t [       1:0] slot_tag_q;
  tag_t              hold_tag;
  tag_t              issue_tag;
  logic              issue;
  logic              bm_done;
  logic [GroupW-1:0] issue_last_group;
  logic [       5:0] issue_span;

  assign out_issue_slot = issue_cnt_q[CtxW-1:0];
  assign issue_span = (6'd1 << in_ctx_eta[out_issue_slot]) - 6'd2;
  assign issue_last_group = GroupW'(issue_span >> LaneBits);
  assign issue_tag = '{
          slot: out_issue_slot,
          group: issue_group_q,
          first: issue_group_q == '0,
          last: issue_group_q == issue_last_group
      };

  // a group is issued when the solvers take input and its result has a place to land
  assign issue = (issue_cnt_q != in_pre_cnt) && (gap_q == '0) && (reserved_q != 2'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_cnt_q   <= '0;
      issue_group_q <= '0;
      gap_q         <= '0;
    end else begin
      if (issue) begin
        gap_q <= GapW'(BmGap - 1);
        if (issue_tag.last) begin
          issue_cnt_q   <= issue_cnt_q + 1'b1;
          issue_group_q <= '0;
        end else begin
          issue_group_q <= issue_group_q + 1'b1;
        end
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q    <= '0;
      reserve_ptr_q <= 1'b0;
      fill_ptr_q    <= 1'b0;
      head_ptr_q    <= 1'b0;
      filled_q      <= '0;
      slot_tag_q    <= '0;
    end else begin
      reserved_q <= reserved_q + 2'(issue) - 2'(in_pass_grant);
      if (issue) begin
        slot_tag_q[reserve_ptr_q] <= issue_tag;
        reserve_ptr_q <= !reserve_ptr_q;
      end
      if (bm_done) begin
        filled_q[fill_ptr_q] <= 1'b1;
        fill_ptr_q <= !fill_ptr_q;
      end
      if (in_pass_grant) begin
        filled_q[head_ptr_q] <= 1'b0;
        head_ptr_q <= !head_ptr_q;
      end
    end
  end

  assign hold_tag = slot_tag_q[head_ptr_q];

  // solver lanes
  // verilator lint_off UNUSEDSIGNAL
  // the lanes run in lockstep, the bound checker compares them
  logic [Lanes-1:0] bm_valid;
  // verilator lint_on UNUSEDSIGNAL
  poly_t [Lanes-1:0] bm_lambda;
  logic [Lanes-1:0][T_W-1:0] bm_len;
  poly_t [1:0][Lanes-1:0] slot_lambda_q;
  logic [1:0][Lanes-1:0][T_W-1:0] slot_len_q;

  assign bm_done = bm_valid[0];

  // A build with fewer lanes must still give every pattern a lane of its own.
  if (LANES < 1 || LANES > Lanes || (LANES < Lanes && Patterns > LANES)) begin : g_lanes_check
    $error("crs_chase_lanes: LANES must cover every pattern");
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_bm
    syn_t test_syn;
    logic [FullPatW-1:0] pattern;

    assign pattern = lane_pattern(issue_group_q, LaneBits'(lane));

    // test syndromes of the lane's pattern
    always_comb begin
      test_syn = in_issue_syn;
      for (int unsigned lrs = 0; lrs < ETA_MAX; lrs++) begin
        if (pattern[lrs]) begin
          for (int unsigned index = 0; index < PAR; index++) begin
            test_syn[index] = test_syn[index] ^ in_issue_contrib[lrs][index];
          end
        end
      end
    end

    // verilator lint_off UNUSEDSIGNAL
    // the lanes need neither the evaluator nor a context, and terms past PAR / 2 are zero
    logic [T_MAX:0][GF_M-1:0] bm_lambda_all;
    logic [T_MAX-1:0][GF_M-1:0] bm_omega;
    logic bm_ctx;
    // verilator lint_on UNUSEDSIGNAL

    assign bm_lambda[lane] = bm_lambda_all[TLimit:0];

    crs_bm #(
        .GF_M          (GF_M),
        .GF_POLY       (GF_POLY),
        .PAR           (PAR),
        .STAGES        (2),
        .ITER_PER_STAGE(TLimit),
        .CTX_W         (1)
    ) u_bm (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (issue),
        .in_syn      (test_syn),
        .in_t        (in_ctx_t[out_issue_slot]),
        .in_rho      (in_ctx_rho[out_issue_slot]),
        .in_ctx      (1'b0),
        .out_valid_q (bm_valid[lane]),
        .out_lambda_q(bm_lambda_all),
        .out_omega_q (bm_omega),
        .out_len_q   (bm_len[lane]),
        .out_ctx_q   (bm_ctx)
    );

  end

  always_ff @(posedge clk) begin
    if (bm_done) begin
      slot_lambda_q[fill_ptr_q] <= bm_lambda;
      slot_len_q[fill_ptr_q]    <= bm_len;
    end
  end

  // pass over the codeword's stored confidences, once they are all in
  tag_t pass_tag_q;
  tag_t score_tag_q;

  assign out_pass_req  = filled_q[head_ptr_q] && in_ctx_stored[hold_tag.slot];
  assign out_pass_slot = in_pass_grant ? hold_tag.slot : pass_tag_q.slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_tag_q  <= '0;
      score_tag_q <= '0;
    end else begin
      if (in_pass_grant) begin
        pass_tag_q <= hold_tag;
      end
      if (in_row_valid && in_row_last) begin
        score_tag_q <= pass_tag_q;
      end
    end
  end

  // least-reliable positions in the row
  logic [ETA_MAX-1:0][W-1:0] row_flip;

  always_comb begin
    for (int unsigned lrs = 0; lrs < ETA_MAX; lrs++) begin
      logic [BaseW-1:0] delta;
      delta = in_ctx_pos[pass_tag_q.slot][lrs] - in_row_base;
      for (int unsigned lane = 0; lane < W; lane++) begin
        row_flip[lrs][lane] = (delta == BaseW'(lane));
      end
    end
  end

  // erased positions in the row, in the codeword's own offsets
  logic [W-1:0] row_ers;

  always_comb begin
    row_ers = '0;
    for (int unsigned run = 0; run < ERS_RUNS; run++) begin
      logic [BaseW-1:0] delta;
      delta = in_row_base - BaseW'(in_ctx_runs[pass_tag_q.slot][run].start);
      for (int unsigned lane = 0; lane < W; lane++) begin
        if ((delta + BaseW'(lane)) < BaseW'(in_ctx_runs[pass_tag_q.slot][run].len)) begin
          row_ers[lane] = 1'b1;
        end
      end
    end
  end

  logic [W-1:0][CONF_W-1:0] conf_s1;

  always_ff @(posedge clk) begin
    if (in_row_valid) begin
      conf_s1 <= in_row_conf;
    end
  end

  // flip scores of the patterns of the group about to start
  // verilator lint_off UNUSEDSIGNAL
  // the lanes run in lockstep, the bound checker compares them
  logic  [Lanes-1:0] lane_valid;
  // verilator lint_on UNUSEDSIGNAL
  cand_t [Lanes-1:0] lane_cand;
  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker only
  logic  [Lanes-1:0] lane_erased;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar lane = LANES; lane < Lanes; lane++) begin : g_no_lane
    assign bm_valid[lane]  = 1'b0;
    assign bm_lambda[lane] = '0;
    assign bm_len[lane]    = '0;
    assign lane_valid[lane] = 1'b0;
    assign lane_cand[lane]  = '0;
    assign lane_erased[lane] = 1'b0;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [FullPatW-1:0] pattern;
    logic [FlipW-1:0] flip_score;
    logic active;

    assign pattern = lane_pattern(hold_tag.group, LaneBits'(lane));
    assign active  = pattern <= FullPatW'((1 << in_ctx_eta[hold_tag.slot]) - 1);

    always_comb begin
      flip_score = '0;
      for (int unsigned lrs = 0; lrs < ETA_MAX; lrs++) begin
        if (pattern[lrs]) begin
          flip_score = flip_score + FlipW'(in_ctx_conf[hold_tag.slot][lrs]);
        end
      end
    end

    logic ok;
    logic [SCORE_W-1:0] score;

    crs_chase_lane #(
        .GF_M     (GF_M),
        .GF_POLY  (GF_POLY),
        .BEAT_SYMS(W),
        .ETA_MAX  (ETA_MAX),
        .SCORE_W  (SCORE_W),
        .T_LIMIT  (TLimit)
    ) u_lane (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_load      (in_pass_grant),
        .in_lambda    (slot_lambda_q[head_ptr_q][lane]),
        .in_len       (slot_len_q[head_ptr_q][lane]),
        .in_t         (in_ctx_t[hold_tag.slot]),
        .in_rho       (in_ctx_rho[hold_tag.slot]),
        .in_active    (active),
        .in_flip_score(flip_score),
        .in_pattern   (pattern[PatW-1:0]),
        .in_row_valid (in_row_valid),
        .in_row_first (in_row_first),
        .in_row_last  (in_row_last),
        .in_row_mask  (in_row_mask),
        .in_row_flip  (row_flip),
        .in_row_ers   (row_ers),
        .in_conf_s1   (conf_s1),
        .out_valid_q  (lane_valid[lane]),
        .out_ok_q     (ok),
        .out_erased_q (lane_erased[lane]),
        .out_score_q  (score)
    );

    assign lane_cand[lane] = '{
            ok: ok,
            score: score,
            pattern: PatW'(lane_pattern(score_tag_q.group, LaneBits'(lane)))
        };
  end

  // best of the group: pairs, quads, all eight, then against the best so far
  logic        tree_valid_s1;
  logic        tree_valid_s2;
  logic        tree_valid_s3;
  tag_t        tree_tag_s1;
  tag_t        tree_tag_s2;
  // verilator lint_off UNUSEDSIGNAL
  // the group number is not needed past the lanes
  tag_t        tree_tag_s3;
  // verilator lint_on UNUSEDSIGNAL
  cand_t [3:0] pair_s1;
  cand_t [1:0] quad_s2;
  cand_t       group_s3;
  cand_t       best_q;
  cand_t       best_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_valid_s1 <= 1'b0;
      tree_valid_s2 <= 1'b0;
      tree_valid_s3 <= 1'b0;
      tree_tag_s1   <= '0;
      tree_tag_s2   <= '0;
      tree_tag_s3   <= '0;
    end else begin
      tree_valid_s1 <= lane_valid[0];
      tree_valid_s2 <= tree_valid_s1;
      tree_valid_s3 <= tree_valid_s2;
      if (lane_valid[0]) begin
        tree_tag_s1 <= score_tag_q;
      end
      if (tree_valid_s1) begin
        tree_tag_s2 <= tree_tag_s1;
      end
      if (tree_valid_s2) begin
        tree_tag_s3 <= tree_tag_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lane_valid[0]) begin
      for (int unsigned pair = 0; pair < 4; pair++) begin
        pair_s1[pair] <= pick(lane_cand[2*pair], lane_cand[2*pair+1]);
      end
    end
    if (tree_valid_s1) begin
      quad_s2[0] <= pick(pair_s1[0], pair_s1[1]);
      quad_s2[1] <= pick(pair_s1[2], pair_s1[3]);
    end
    if (tree_valid_s2) begin
      group_s3 <= pick(quad_s2[0], quad_s2[1]);
    end
  end

  assign best_next = tree_tag_s3.first ? group_s3 : pick(best_q, group_s3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_q             <= '0;
      out_done_q         <= 1'b0;
      out_done_slot_q    <= '0;
      out_done_ok_q      <= 1'b0;
      out_done_pattern_q <= '0;
    end else begin
      out_done_q <= tree_valid_s3 && tree_tag_s3.last;
      if (tree_valid_s3) begin
        best_q <= best_next;
      end
      if (tree_valid_s3 && tree_tag_s3.last) begin
        out_done_slot_q    <= tree_tag_s3.slot;
        out_done_ok_q      <= best_next.ok;
        out_done_pattern_q <= best_next.pattern;
      end
    end
  end

endmodule
