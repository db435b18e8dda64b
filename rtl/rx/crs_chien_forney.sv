module crs_chien_forney
  import crs_pkg::*;
  import crs_gf_pkg::*;
#(
    parameter int unsigned GF_M           = 10,
    parameter int unsigned BEAT_SYMS      = 48,
    parameter int unsigned N_MAX          = 1023,
    parameter int unsigned GF_POLY        = 32'h409,
    parameter int unsigned FCR            = 1,
    parameter int unsigned T_LIMIT        = T_MAX,
    parameter int unsigned REPLAY_LATENCY = HARD_LATENCY,
    // codewords in flight between their start and their queue write
    parameter int unsigned TAGS           = 16,
    parameter int unsigned PICKS          = 2
) (
    input logic clk,
    input logic rst_n,

    input crs_marks_t front_chien_marks_q,

    input logic                                 keq_chien_valid_q,
    input logic         [    T_MAX:0][GF_M-1:0] keq_chien_lambda_q,
    input logic         [    T_W-1:0]           keq_chien_len_q,
    // a build with a lower T_LIMIT takes the 2 T_LIMIT low terms, the others being zero
    // verilator lint_off UNUSEDSIGNAL
    input logic         [PAR_MAX-1:0][GF_M-1:0] keq_chien_omega_q,
    input logic         [  PAR_MAX:0][GF_M-1:0] keq_chien_gamma_q,
    // verilator lint_on UNUSEDSIGNAL
    input crs_ers_ctx_t                         keq_chien_ctx_q,

    output logic                   chien_queue_wr_valid_q,
    output logic      [QIDX_W-1:0] chien_queue_wr_entry_q,
    output crs_desc_t              chien_queue_wr_desc_q
);

  localparam int unsigned W = BEAT_SYMS;
  localparam int unsigned SplitW = $clog2(W + 1);
  localparam int unsigned LaneW = $clog2(W);
  localparam int unsigned Quarter = W / ILV_MAX;
  localparam int unsigned IlvValues = 3;
  localparam int unsigned TagBits = $clog2(TAGS);
  localparam int unsigned Par = 2 * T_LIMIT;
  localparam int unsigned Points = 3;
  localparam int unsigned ErrataRoots = Points;
  localparam int unsigned ErrataRootDepth = 1 << $clog2(Par);
  // codewords from their solver result to their first errata position, at most one every
  // CW_MIN_CYCLES within the replay latency and the wait after it
  localparam int unsigned ErrataSlots = 1 << $clog2(REPLAY_LATENCY / CW_MIN_CYCLES + 8);
  localparam int unsigned TakenW = $clog2(Points + 1);

  if (N_MAX > gf_order(
          GF_M
      ) || GF_M < 4 || GF_M > SYM_W_MAX || W >= (1 << IDX_W) || W % ILV_MAX != 0) begin : g_check
    $error("crs_chien_forney: unsupported parameters");
  end

  if (T_LIMIT < 1 || T_LIMIT > T_MAX) begin : g_limit_check
    $error("crs_chien_forney: T_LIMIT must lie between 1 and T_MAX");
  end

  // a block opens on the row that closes the one before, so two blocks hold tags
  if (TAGS < 2 * ILV_MAX || (TAGS & (TAGS - 1)) != 0) begin : g_tags_check
    $error("crs_chien_forney: TAGS must be a power of two of at least 2 ILV_MAX");
  end

  if (PICKS < 1 || PICKS > 2) begin : g_picks_check
    $error("crs_chien_forney: PICKS must be 1 or 2");
  end

  // codewords end CW_MIN_CYCLES apart with up to T_LIMIT roots each
  if (PICKS * CW_MIN_CYCLES < T_LIMIT) begin : g_picks_limit_check
    $error(
        "crs_chien_forney: PICKS roots a cycle must take the T_LIMIT roots of a codeword within CW_MIN_CYCLES"
    );
  end

  if (REPLAY_LATENCY < 2 * CW_MIN_CYCLES || REPLAY_LATENCY > HARD_LATENCY) begin : g_replay_check
    $error("crs_chien_forney: REPLAY_LATENCY must lie between 2 CW_MIN_CYCLES and HARD_LATENCY");
  end

  typedef logic [GF_M-1:0] sym_t;
  typedef sym_t [GF_M-1:0] columns_t;
  typedef columns_t [T_LIMIT:0] lambda_columns_t;
  typedef logic [T_LIMIT:0][GF_M-1:0] lambda_t;
  typedef logic [LaneW-1:0] lane_idx_t;
  typedef lane_idx_t [W-1:0] lane_map_t;
  typedef logic [ILV_MAX-1:0][N_W-1:0] bases_t;

  typedef struct packed {
    logic               close_end;
    logic               open;
    logic [ILV_W-1:0]   close_ilv;
    logic [ILV_W-1:0]   open_ilv;
    logic [SLOT_W-1:0]  close_phase;
    logic [SLOT_W-1:0]  open_phase;
    bases_t             close_base;
    bases_t             open_base;
    logic [TagBits-1:0] close_tag;
    logic [TagBits-1:0] open_tag;
  } meta_t;

  function automatic columns_t alpha_columns(input longint exponent);
    columns_t columns;
    columns[0] = GF_M'(gf_alpha_pow(exponent, GF_M, GF_POLY));
    for (int unsigned bit_idx = 1; bit_idx < GF_M; bit_idx++) begin
      columns[bit_idx] = GF_M'(gf_xtime(columns[bit_idx-1], GF_M, GF_POLY));
    end
    return columns;
  endfunction

  function automatic sym_t apply_columns(input sym_t x, input columns_t columns);
    sym_t sum;
    sum = '0;
    for (int unsigned bit_idx = 0; bit_idx < GF_M; bit_idx++) begin
      if (x[bit_idx]) sum = sum ^ columns[bit_idx];
    end
    return sum;
  endfunction

  // one row further on, term k advances by alpha^(k W / I)
  function automatic lambda_columns_t build_lambda_step(input int unsigned syms);
    lambda_columns_t columns;
    for (int unsigned term = 0; term <= T_LIMIT; term++) begin
      columns[term] = alpha_columns(longint'(term) * longint'(syms));
    end
    return columns;
  endfunction

  function automatic lambda_t advance_lambda(input lambda_t lambda, input lambda_columns_t columns);
    lambda_t stepped;
    stepped[0] = lambda[0];
    for (int unsigned term = 1; term <= T_LIMIT; term++) begin
      stepped[term] = apply_columns(lambda[term], columns[term]);
    end
    return stepped;
  endfunction

  // Evaluator x of depth I serves lane I * (x mod W/I) + x div (W/I), so the lanes of one
  // phase take W/I evaluators in their own order. lane_to_pos is the inverse.
  function automatic lane_map_t pos_to_lane(input int unsigned ilv);
    lane_map_t   map;
    int unsigned segment;
    segment = W >> ilv;
    for (int unsigned pos = 0; pos < W; pos++) begin
      map[pos] = lane_idx_t'((1 << ilv) * (pos % segment) + pos / segment);
    end
    return map;
  endfunction

  function automatic lane_map_t lane_to_pos(input int unsigned ilv);
    lane_map_t   map;
    int unsigned segment;
    segment = W >> ilv;
    for (int unsigned lane = 0; lane < W; lane++) begin
      map[lane] = lane_idx_t'((lane % (1 << ilv)) * segment + lane / (1 << ilv));
    end
    return map;
  endfunction

  function automatic logic [SLOT_W-1:0] phase_mask(input logic [ILV_W-1:0] ilv);
    return SLOT_W'(ilv_depth(ilv) - 1'b1);
  endfunction

  // phase of the evaluators in a quarter of the row
  function automatic logic [SLOT_W-1:0] quarter_phase(input logic [ILV_W-1:0] ilv,
                                                      input int unsigned quarter);
    unique case (ilv)
      2'd0: return '0;
      2'd1: return SLOT_W'(quarter >> 1);
      default: return SLOT_W'(quarter);
    endcase
  endfunction

  localparam lambda_columns_t LambdaStepFull = build_lambda_step(W);
  localparam lambda_columns_t LambdaStepHalf = build_lambda_step(W / 2);
  localparam lambda_columns_t LambdaStepQuarter = build_lambda_step(Quarter);
  localparam lane_map_t [IlvValues-1:0] PosToLane = '{
      pos_to_lane(2),
      pos_to_lane(1),
      pos_to_lane(0)
  };
  localparam lane_map_t [IlvValues-1:0] LaneToPos = '{
      lane_to_pos(2),
      lane_to_pos(1),
      lane_to_pos(0)
  };

  // replayed rows
  logic [IDX_W-1:0] lookup_sop_idx;
  logic             valid_s0;
  logic             sop_s0;
  logic [IDX_W-1:0] sop_idx_s0;
  logic             eop_s0;
  logic [IDX_W-1:0] eop_idx_s0;
  logic             abort_s0;
  logic [ROW_W-1:0] row_s0;

  crs_chien_replay #(
      .BEAT_SYMS(W),
      .LATENCY  (REPLAY_LATENCY)
  ) u_replay (
      .clk                 (clk),
      .rst_n               (rst_n),
      .in_marks            (front_chien_marks_q),
      .in_lookup_row       (keq_chien_ctx_q.hard.start_row),
      .out_lookup_sop_idx_d(lookup_sop_idx),
      .out_valid_q         (valid_s0),
      .out_sop_q           (sop_s0),
      .out_sop_idx_q       (sop_idx_s0),
      .out_eop_q           (eop_s0),
      .out_eop_idx_q       (eop_idx_s0),
      .out_abort_q         (abort_s0),
      .out_row_q           (row_s0)
  );

  // erasures in use
  logic [ERS_CNT_W-1:0] keq_rho;

  assign keq_rho = keq_chien_ctx_q.flags.used ? keq_chien_ctx_q.ers.rho : '0;

  // solver results of the next block with their starting values, in slot order
  logic                                 head_pop;
  logic                                 head_valid;
  lambda_t       [ILV_MAX-1:0]          head_lambda;
  crs_hard_ctx_t [ILV_MAX-1:0]          head_ctx;
  logic          [ILV_MAX-1:0][T_W-1:0] head_deg;
  logic          [ILV_MAX-1:0]          head_prefail;

  crs_chien_start #(
      .GF_M     (GF_M),
      .BEAT_SYMS(W),
      .GF_POLY  (GF_POLY),
      .T_LIMIT  (T_LIMIT),
      .LATENCY  (REPLAY_LATENCY)
  ) u_start (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (keq_chien_valid_q),
      .in_lambda    (keq_chien_lambda_q),
      .in_len       (keq_chien_len_q),
      .in_rho       (keq_rho),
      .in_ctx       (keq_chien_ctx_q.hard),
      .in_sop_idx   (lookup_sop_idx),
      .in_pop       (head_pop),
      .out_valid_q  (head_valid),
      .out_lambda_q (head_lambda),
      .out_ctx_q    (head_ctx),
      .out_deg_q    (head_deg),
      .out_prefail_q(head_prefail)
  );

  // opening block, its codewords by lane phase
  logic                  open;
  logic    [  ILV_W-1:0] open_ilv;
  logic    [ SLOT_W-1:0] open_phase;
  lambda_t [ILV_MAX-1:0] open_lambda;
  logic    [ILV_MAX-1:0] open_prefail;
  bases_t                open_base;

  assign open = sop_s0 && head_valid && (head_ctx[0].start_row == row_s0);
  assign head_pop = open;
  assign open_ilv = head_ctx[0].prof.ilv;
  assign open_phase = sop_idx_s0[SLOT_W-1:0] & phase_mask(open_ilv);

  // phase p of the start row holds symbol -(s / I) - [p < r] of its codeword
  always_comb begin
    logic [SLOT_W-1:0] slot;
    for (int unsigned phase = 0; phase < ILV_MAX; phase++) begin
      slot = (SLOT_W'(phase) - open_phase) & phase_mask(open_ilv);
      open_lambda[phase] = head_lambda[slot];
      open_prefail[phase] = head_prefail[slot];
      open_base[phase] = N_W'(0) - N_W'(sop_idx_s0 >> open_ilv) - N_W'(SLOT_W'(phase) < open_phase);
    end
  end

  // active block, whose registers feed the closing evaluators
  logic                  active_valid_q;
  logic    [  ILV_W-1:0] active_ilv_q;
  logic    [ SLOT_W-1:0] active_phase_q;
  logic    [ILV_MAX-1:0] active_prefail_q;
  logic    [TagBits-1:0] active_tag_q;
  logic    [TagBits-1:0] tag_next_q;
  bases_t                active_base_q;
  lambda_t [ILV_MAX-1:0] active_lambda_q;

  logic                  close_live;
  logic                  close_end;
  logic                  live;
  logic    [ SplitW-1:0] split;
  logic    [      W-1:0] close_lanes;
  logic    [      W-1:0] open_lanes;
  logic    [      W-1:0] close_mask;
  logic    [      W-1:0] open_mask;
  logic                  active_step;
  logic    [  ILV_W-1:0] step_ilv;
  lambda_t [ILV_MAX-1:0] step_lambda;

  assign close_live = active_valid_q && valid_s0;
  assign close_end = close_live && eop_s0;
  assign live = close_live || open;
  assign split = sop_s0 ? SplitW'(sop_idx_s0) : SplitW'(W);

  // lanes of each block, then evaluators of each block
  always_comb begin
    for (int unsigned lane = 0; lane < W; lane++) begin
      close_lanes[lane] = close_live && (SplitW'(lane) < split) &&
          (!eop_s0 || (IDX_W'(lane) <= eop_idx_s0));
      open_lanes[lane] = open && (IDX_W'(lane) >= sop_idx_s0);
    end
    for (int unsigned pos = 0; pos < W; pos++) begin
      unique case (active_ilv_q)
        2'd0: close_mask[pos] = close_lanes[PosToLane[0][pos]];
        2'd1: close_mask[pos] = close_lanes[PosToLane[1][pos]];
        default: close_mask[pos] = close_lanes[PosToLane[2][pos]];
      endcase
      close_mask[pos] = close_mask[pos] &&
          !active_prefail_q[quarter_phase(active_ilv_q, pos/Quarter)];
      unique case (open_ilv)
        2'd0: open_mask[pos] = open_lanes[PosToLane[0][pos]];
        2'd1: open_mask[pos] = open_lanes[PosToLane[1][pos]];
        default: open_mask[pos] = open_lanes[PosToLane[2][pos]];
      endcase
      open_mask[pos] = open_mask[pos] && !open_prefail[quarter_phase(open_ilv, pos/Quarter)];
    end
  end

  // row step
  assign active_step = open || (close_live && !eop_s0);
  assign step_ilv = open ? open_ilv : active_ilv_q;

  for (genvar phase = 0; phase < ILV_MAX; phase++) begin : g_step
    lambda_t lambda;

    assign lambda = open ? open_lambda[phase] : active_lambda_q[phase];

    if (phase == 0) begin : g_any_depth
      always_comb begin
        unique case (step_ilv)
          2'd0: step_lambda[phase] = advance_lambda(lambda, LambdaStepFull);
          2'd1: step_lambda[phase] = advance_lambda(lambda, LambdaStepHalf);
          default: step_lambda[phase] = advance_lambda(lambda, LambdaStepQuarter);
        endcase
      end
    end else if (phase == 1) begin : g_two_or_four
      assign step_lambda[phase] = (step_ilv == 2'd1) ? advance_lambda(
          lambda, LambdaStepHalf
      ) : advance_lambda(
          lambda, LambdaStepQuarter
      );
    end else begin : g_four
      assign step_lambda[phase] = advance_lambda(lambda, LambdaStepQuarter);
    end
  end

  always_ff @(posedge clk) begin
    if (active_step) begin
      active_lambda_q <= step_lambda;
    end
  end

  // an abort never meets a block with solver results, but drops it all the same
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_valid_q   <= 1'b0;
      active_ilv_q     <= '0;
      active_phase_q   <= '0;
      active_prefail_q <= '0;
      active_tag_q     <= '0;
      tag_next_q       <= '0;
      active_base_q    <= '0;
    end else if (open) begin
      active_valid_q   <= 1'b1;
      active_ilv_q     <= open_ilv;
      active_phase_q   <= open_phase;
      active_prefail_q <= open_prefail;
      active_tag_q     <= tag_next_q;
      tag_next_q       <= tag_next_q + TagBits'(ilv_depth(open_ilv));
      for (int unsigned phase = 0; phase < ILV_MAX; phase++) begin
        active_base_q[phase] <= open_base[phase] + N_W'(W >> open_ilv);
      end
    end else if (close_end || (abort_s0 && !eop_s0)) begin
      active_valid_q <= 1'b0;
    end else if (close_live) begin
      for (int unsigned phase = 0; phase < ILV_MAX; phase++) begin
        active_base_q[phase] <= active_base_q[phase] + N_W'(W >> active_ilv_q);
      end
    end
  end

  // evaluators, each quarter of a bank fed by the locator of one phase
  lambda_t [ILV_MAX-1:0] close_quarter_lambda;
  lambda_t [ILV_MAX-1:0] open_quarter_lambda;

  always_comb begin
    for (int unsigned quarter = 0; quarter < ILV_MAX; quarter++) begin
      close_quarter_lambda[quarter] = active_lambda_q[quarter_phase(active_ilv_q, quarter)];
      open_quarter_lambda[quarter]  = open_lambda[quarter_phase(open_ilv, quarter)];
    end
  end

  logic [W-1:0][GF_M-1:0] close_even_s1;
  logic [W-1:0][GF_M-1:0] close_odd_s1;
  logic [W-1:0][GF_M-1:0] open_even_s1;
  logic [W-1:0][GF_M-1:0] open_odd_s1;

  for (genvar pos = 0; pos < W; pos++) begin : g_pos
    crs_chien_lane #(
        .GF_M   (GF_M),
        .GF_POLY(GF_POLY),
        .LANE   (pos),
        .T_LIMIT(T_LIMIT)
    ) u_close (
        .clk       (clk),
        .in_en     (close_live),
        .in_lambda (close_quarter_lambda[pos/Quarter]),
        .out_even_q(close_even_s1[pos]),
        .out_odd_q (close_odd_s1[pos])
    );

    crs_chien_lane #(
        .GF_M   (GF_M),
        .GF_POLY(GF_POLY),
        .LANE   (pos),
        .T_LIMIT(T_LIMIT)
    ) u_open (
        .clk       (clk),
        .in_en     (open),
        .in_lambda (open_quarter_lambda[pos/Quarter]),
        .out_even_q(open_even_s1[pos]),
        .out_odd_q (open_odd_s1[pos])
    );
  end

  logic               live_s1;
  logic  [     W-1:0] close_mask_s1;
  logic  [     W-1:0] open_mask_s1;
  logic  [SplitW-1:0] split_s1;
  meta_t              meta_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_s1       <= 1'b0;
      close_mask_s1 <= '0;
      open_mask_s1  <= '0;
    end else begin
      live_s1       <= live;
      close_mask_s1 <= close_mask;
      open_mask_s1  <= open_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (live) begin
      split_s1 <= split;
      meta_s1 <= '{
          close_end: close_end,
          open: open,
          close_ilv: active_ilv_q,
          open_ilv: open_ilv,
          close_phase: active_phase_q,
          open_phase: open_phase,
          close_base: active_base_q,
          open_base: open_base,
          close_tag: active_tag_q,
          open_tag: tag_next_q
      };
    end
  end

  // roots by evaluator, then back in lane order
  logic [W-1:0] close_root_s1;
  logic [W-1:0] open_root_s1;
  logic [W-1:0] root_s1;

  always_comb begin
    lane_idx_t pos;
    for (int unsigned index = 0; index < W; index++) begin
      close_root_s1[index] = close_mask_s1[index] && (close_even_s1[index] == close_odd_s1[index]);
      open_root_s1[index]  = open_mask_s1[index] && (open_even_s1[index] == open_odd_s1[index]);
    end
    for (int unsigned lane = 0; lane < W; lane++) begin
      if (SplitW'(lane) < split_s1) begin
        unique case (meta_s1.close_ilv)
          2'd0: pos = LaneToPos[0][lane];
          2'd1: pos = LaneToPos[1][lane];
          default: pos = LaneToPos[2][lane];
        endcase
        root_s1[lane] = close_root_s1[pos];
      end else begin
        unique case (meta_s1.open_ilv)
          2'd0: pos = LaneToPos[0][lane];
          2'd1: pos = LaneToPos[1][lane];
          default: pos = LaneToPos[2][lane];
        endcase
        root_s1[lane] = open_root_s1[pos];
      end
    end
  end

  // roots of the row in lane order
  logic                            live_s5;
  logic  [ SplitW-1:0]             count_s5;
  logic  [ILV_MAX-1:0][SplitW-1:0] close_count_s5;
  logic  [ILV_MAX-1:0][SplitW-1:0] open_count_s5;
  logic  [      W-1:0][ LaneW-1:0] root_lane_s5;
  logic  [ SplitW-1:0]             split_s5;
  meta_t                           meta_s5;

  crs_chien_compact #(
      .BEAT_SYMS(W),
      .META_W   ($bits(meta_t))
  ) u_compact (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_live          (live_s1),
      .in_root          (root_s1),
      .in_split         (split_s1),
      .in_close_ilv     (meta_s1.close_ilv),
      .in_open_ilv      (meta_s1.open_ilv),
      .in_meta          (meta_s1),
      .out_live_q       (live_s5),
      .out_count_q      (count_s5),
      .out_close_count_q(close_count_s5),
      .out_open_count_q (open_count_s5),
      .out_lane_q       (root_lane_s5),
      .out_split_q      (split_s5),
      .out_meta_q       (meta_s5)
  );

  // roots regrouped by codeword for the errata values
  logic [    ILV_MAX-1:0][QIDX_W-1:0] head_entry;
  logic [ErrataRoots-1:0]             errata_root_valid;
  logic [ErrataRoots-1:0][   N_W-1:0] errata_root_offset;
  logic                               errata_root_end;
  logic [     TakenW-1:0]             errata_taken;
  logic                               search_end_valid;
  logic [     QIDX_W-1:0]             search_end_entry;
  logic                               search_end_fail;

  always_comb begin
    for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
      head_entry[slot] = head_ctx[slot].entry;
    end
  end

  assign search_end_valid = errata_root_end;

  crs_chien_roots #(
      .BEAT_SYMS (W),
      .TAG_BITS  (TagBits),
      .T_LIMIT   (T_LIMIT),
      .PICKS     (PICKS),
      .ROOTS     (ErrataRoots),
      .ROOT_DEPTH(ErrataRootDepth),
      .TAKEN_W   (TakenW)
  ) u_roots (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_ctx_wr        (open),
      .in_ctx_tag       (tag_next_q),
      .in_ctx_ilv       (open_ilv),
      .in_ctx_entry     (head_entry),
      .in_ctx_deg       (head_deg),
      .in_ctx_prefail   (head_prefail),
      .in_live          (live_s5),
      .in_count         (count_s5),
      .in_lane          (root_lane_s5),
      .in_split         (split_s5),
      .in_close_end     (meta_s5.close_end),
      .in_open          (meta_s5.open),
      .in_close_ilv     (meta_s5.close_ilv),
      .in_open_ilv      (meta_s5.open_ilv),
      .in_close_phase   (meta_s5.close_phase),
      .in_open_phase    (meta_s5.open_phase),
      .in_close_base    (meta_s5.close_base),
      .in_open_base     (meta_s5.open_base),
      .in_close_tag     (meta_s5.close_tag),
      .in_open_tag      (meta_s5.open_tag),
      .in_close_count   (close_count_s5),
      .in_open_count    (open_count_s5),
      .in_taken         (errata_taken),
      .out_root_valid_q (errata_root_valid),
      .out_root_offset_q(errata_root_offset),
      .out_root_end_q   (errata_root_end),
      .out_end_entry_q  (search_end_entry),
      .out_end_fail_q   (search_end_fail)
  );

  // values at the error roots and the erasures, with the solver result as the codeword's input
  typedef struct packed {
    crs_ers_flags_t    flags;
    crs_profile_t      prof;
    logic [QIDX_W-1:0] entry;
  } errata_ctx_t;

  crs_ers_in_t                             errata_ers;
  errata_ctx_t                             errata_ctx;
  logic             [Points-1:0]           value_valid;
  // erased positions are told apart by the checker only
  // verilator lint_off UNUSEDSIGNAL
  logic             [Points-1:0]           value_erased;
  // verilator lint_on UNUSEDSIGNAL
  logic             [Points-1:0][ N_W-1:0] value_offset;
  logic             [Points-1:0][GF_M-1:0] value;
  logic                                    value_cw_valid;
  crs_errata_fail_t                        value_cw_fail;
  errata_ctx_t                             value_cw_ctx;

  assign errata_ers = '{
          n: keq_chien_ctx_q.hard.prof.n,
          t: keq_chien_ctx_q.hard.prof.t,
          used: keq_chien_ctx_q.flags.used,
          ers: keq_chien_ctx_q.ers
      };
  assign errata_ctx = '{
          flags: keq_chien_ctx_q.flags,
          prof: keq_chien_ctx_q.hard.prof,
          entry: keq_chien_ctx_q.hard.entry
      };

  crs_chien_errata #(
      .GF_M      (GF_M),
      .GF_POLY   (GF_POLY),
      .FCR       (FCR),
      .PAR       (Par),
      .POINTS    (Points),
      .ROOTS     (ErrataRoots),
      .SLOTS     (ErrataSlots),
      .ROOT_DEPTH(ErrataRootDepth),
      .CTX_W     ($bits(errata_ctx_t))
  ) u_errata (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_cw_valid     (keq_chien_valid_q),
      .in_cw_omega     (keq_chien_omega_q[Par-1:0]),
      .in_cw_gamma     (keq_chien_gamma_q[Par:0]),
      .in_cw_lambda    (keq_chien_lambda_q),
      .in_cw_ers       (errata_ers),
      .in_cw_ctx       (errata_ctx),
      .in_root_valid   (errata_root_valid),
      .in_root_offset  (errata_root_offset),
      .in_root_end     (errata_root_end),
      .out_valid_q     (value_valid),
      .out_erased_q    (value_erased),
      .out_offset_q    (value_offset),
      .out_value_q     (value),
      .out_cw_valid_q  (value_cw_valid),
      .out_cw_fail_q   (value_cw_fail),
      .out_cw_ctx_q    (value_cw_ctx),
      .out_root_taken_q(errata_taken)
  );

  // descriptors
  crs_chien_desc #(
      .GF_M   (GF_M),
      .T_LIMIT(T_LIMIT),
      .POINTS (Points),
      .DEPTH  (ErrataSlots)
  ) u_desc (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_end_valid(search_end_valid),
      .in_end_entry(search_end_entry),
      .in_end_fail (search_end_fail),
      .in_valid    (value_valid),
      .in_offset   (value_offset),
      .in_value    (value),
      .in_cw_valid (value_cw_valid),
      .in_cw_fail  (value_cw_fail),
      .in_cw_flags (value_cw_ctx.flags),
      .in_cw_prof  (value_cw_ctx.prof),
      .in_cw_entry (value_cw_ctx.entry),
      .out_valid_q (chien_queue_wr_valid_q),
      .out_entry_q (chien_queue_wr_entry_q),
      .out_desc_q  (chien_queue_wr_desc_q)
  );

endmodule
