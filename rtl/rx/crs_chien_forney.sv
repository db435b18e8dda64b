module crs_chien_forney
  import crs_pkg::*;
  import crs_gf_pkg::*;
#(
    parameter int unsigned GF_M      = 10,
    parameter int unsigned BEAT_SYMS = 48,
    parameter int unsigned N_MAX     = 1023,
    parameter int unsigned GF_POLY   = 32'h409,
    parameter int unsigned FCR       = 1
) (
    input logic clk,
    input logic rst_n,

    input crs_marks_t front_chien_marks_q,

    input logic                                bm_chien_valid_q,
    input logic          [  T_MAX:0][GF_M-1:0] bm_chien_lambda_q,
    input logic          [T_MAX-1:0][GF_M-1:0] bm_chien_omega_q,
    input logic          [  T_W-1:0]           bm_chien_len_q,
    input crs_hard_ctx_t                       bm_chien_ctx_q,

    output logic                   chien_queue_wr_valid_q,
    output logic      [QIDX_W-1:0] chien_queue_wr_entry_q,
    output crs_desc_t              chien_queue_wr_desc_q
);

  localparam int unsigned W = BEAT_SYMS;
  localparam int unsigned SplitW = $clog2(W + 1);
  localparam int unsigned LaneW = $clog2(W);
  localparam int unsigned RecMax = (W < 2 * T_MAX) ? W : 2 * T_MAX;
  // codewords in flight between their start and their queue write
  localparam int unsigned TagBits = 2;
  localparam int unsigned Picks = 2;

  if (N_MAX > gf_order(GF_M) || GF_M < 4 || GF_M > SYM_W_MAX || W >= (1 << IDX_W)) begin : g_check
    $error("crs_chien_forney: unsupported parameters");
  end

  typedef logic [GF_M-1:0] sym_t;
  typedef sym_t [GF_M-1:0] columns_t;
  typedef columns_t [T_MAX:0] lambda_columns_t;
  typedef columns_t [T_MAX-1:0] omega_columns_t;

  typedef struct packed {
    logic               close_end;
    logic               open;
    logic [N_W-1:0]     close_base;
    logic [N_W-1:0]     open_base;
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

  // one row further on, term k advances by alpha^(k W) and omega term k by alpha^((k + FCR) W)
  function automatic lambda_columns_t build_lambda_step();
    lambda_columns_t columns;
    for (int unsigned term = 0; term <= T_MAX; term++) begin
      columns[term] = alpha_columns(longint'(term) * longint'(W));
    end
    return columns;
  endfunction

  function automatic omega_columns_t build_omega_step();
    omega_columns_t columns;
    for (int unsigned term = 0; term < T_MAX; term++) begin
      columns[term] = alpha_columns((longint'(term) + longint'(FCR)) * longint'(W));
    end
    return columns;
  endfunction

  localparam lambda_columns_t LambdaStep = build_lambda_step();
  localparam omega_columns_t OmegaStep = build_omega_step();

  // replayed rows
  logic [IDX_W-1:0] lookup_sop_idx;
  logic             valid_s0;
  logic             sop_s0;
  logic [IDX_W-1:0] sop_idx_s0;
  logic             eop_s0;
  logic [IDX_W-1:0] eop_idx_s0;
  logic             abort_s0;
  logic [ROW_W-1:0] row_s0;

  crs_chien_replay u_replay (
      .clk                 (clk),
      .rst_n               (rst_n),
      .in_marks            (front_chien_marks_q),
      .in_lookup_row       (bm_chien_ctx_q.start_row),
      .out_lookup_sop_idx_d(lookup_sop_idx),
      .out_valid_q         (valid_s0),
      .out_sop_q           (sop_s0),
      .out_sop_idx_q       (sop_idx_s0),
      .out_eop_q           (eop_s0),
      .out_eop_idx_q       (eop_idx_s0),
      .out_abort_q         (abort_s0),
      .out_row_q           (row_s0)
  );

  // solver results with their starting values
  logic                                head_pop;
  logic                                head_valid;
  logic          [  T_MAX:0][GF_M-1:0] head_lambda;
  logic          [T_MAX-1:0][GF_M-1:0] head_omega;
  crs_hard_ctx_t                       head_ctx;
  logic          [  T_W-1:0]           head_deg;
  logic                                head_prefail;

  crs_chien_start #(
      .GF_M   (GF_M),
      .GF_POLY(GF_POLY),
      .FCR    (FCR)
  ) u_start (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (bm_chien_valid_q),
      .in_lambda    (bm_chien_lambda_q),
      .in_omega     (bm_chien_omega_q),
      .in_len       (bm_chien_len_q),
      .in_ctx       (bm_chien_ctx_q),
      .in_sop_idx   (lookup_sop_idx),
      .in_pop       (head_pop),
      .out_valid_q  (head_valid),
      .out_lambda_q (head_lambda),
      .out_omega_q  (head_omega),
      .out_ctx_q    (head_ctx),
      .out_deg_q    (head_deg),
      .out_prefail_q(head_prefail)
  );

  // active codeword, whose registers feed the lanes below a start
  logic                         active_valid_q;
  logic                         active_prefail_q;
  logic [TagBits-1:0]           active_tag_q;
  logic [TagBits-1:0]           tag_next_q;
  logic [    N_W-1:0]           active_base_q;
  logic [    T_MAX:0][GF_M-1:0] active_lambda_q;
  logic [  T_MAX-1:0][GF_M-1:0] active_omega_q;

  logic                         open;
  logic                         close_live;
  logic                         close_end;
  logic                         live;
  logic [ SplitW-1:0]           split;
  logic [      W-1:0]           close_mask;
  logic [      W-1:0]           open_mask;
  logic [      W-1:0]           lane_open;
  logic                         active_step;
  logic [    T_MAX:0][GF_M-1:0] step_lambda;
  logic [  T_MAX-1:0][GF_M-1:0] step_omega;

  assign open = sop_s0 && head_valid && (head_ctx.start_row == row_s0);
  assign head_pop = open;
  assign close_live = active_valid_q && valid_s0;
  assign close_end = close_live && eop_s0;
  assign live = close_live || open;
  assign split = sop_s0 ? SplitW'(sop_idx_s0) : SplitW'(W);

  // lanes of each codeword
  always_comb begin
    for (int unsigned lane = 0; lane < W; lane++) begin
      close_mask[lane] = close_live && !active_prefail_q && (SplitW'(lane) < split) &&
          (!eop_s0 || (IDX_W'(lane) <= eop_idx_s0));
      open_mask[lane] = open && !head_prefail && (IDX_W'(lane) >= sop_idx_s0);
      lane_open[lane] = sop_s0 && (IDX_W'(lane) >= sop_idx_s0);
    end
  end

  // row step
  assign active_step = open || (close_live && !eop_s0);

  always_comb begin
    logic [  T_MAX:0][GF_M-1:0] lambda;
    logic [T_MAX-1:0][GF_M-1:0] omega;
    lambda = open ? head_lambda : active_lambda_q;
    omega = open ? head_omega : active_omega_q;
    step_lambda[0] = lambda[0];
    for (int unsigned term = 1; term <= T_MAX; term++) begin
      step_lambda[term] = apply_columns(lambda[term], LambdaStep[term]);
    end
    for (int unsigned term = 0; term < T_MAX; term++) begin
      step_omega[term] = apply_columns(omega[term], OmegaStep[term]);
    end
  end

  always_ff @(posedge clk) begin
    if (active_step) begin
      active_lambda_q <= step_lambda;
      active_omega_q  <= step_omega;
    end
  end

  // an abort never meets a codeword with a solver result, but drops it all the same
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_valid_q   <= 1'b0;
      active_prefail_q <= 1'b0;
      active_tag_q     <= '0;
      tag_next_q       <= '0;
      active_base_q    <= '0;
    end else if (open) begin
      active_valid_q   <= 1'b1;
      active_prefail_q <= head_prefail;
      active_tag_q     <= tag_next_q;
      tag_next_q       <= tag_next_q + TagBits'(1);
      active_base_q    <= N_W'(W) - N_W'(sop_idx_s0);
    end else if (close_end || (abort_s0 && !eop_s0)) begin
      active_valid_q <= 1'b0;
    end else if (close_live) begin
      active_base_q <= active_base_q + N_W'(W);
    end
  end

  // lane evaluation
  logic [W-1:0][GF_M-1:0] even_s1;
  logic [W-1:0][GF_M-1:0] odd_s1;
  logic [W-1:0][GF_M-1:0] omega_s1;

  for (genvar lane = 0; lane < W; lane++) begin : g_lane
    crs_chien_lane #(
        .GF_M   (GF_M),
        .GF_POLY(GF_POLY),
        .FCR    (FCR),
        .LANE   (lane)
    ) u_lane (
        .clk            (clk),
        .in_en          (live),
        .in_sel_open    (lane_open[lane]),
        .in_close_lambda(active_lambda_q),
        .in_close_omega (active_omega_q),
        .in_open_lambda (head_lambda),
        .in_open_omega  (head_omega),
        .out_even_q     (even_s1[lane]),
        .out_odd_q      (odd_s1[lane]),
        .out_omega_q    (omega_s1[lane])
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
          close_base: active_base_q,
          open_base: N_W'(0) - N_W'(sop_idx_s0),
          close_tag: active_tag_q,
          open_tag: tag_next_q
      };
    end
  end

  // roots of the row in lane order
  logic                          live_s5;
  logic  [SplitW-1:0]            count_s5;
  logic  [SplitW-1:0]            close_count_s5;
  logic  [SplitW-1:0]            open_count_s5;
  logic  [RecMax-1:0][ GF_M-1:0] root_omega_s5;
  logic  [RecMax-1:0][ GF_M-1:0] root_odd_s5;
  logic  [RecMax-1:0][LaneW-1:0] root_lane_s5;
  logic  [SplitW-1:0]            split_s5;
  meta_t                         meta_s5;

  crs_chien_compact #(
      .GF_M     (GF_M),
      .BEAT_SYMS(W),
      .META_W   ($bits(meta_t))
  ) u_compact (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_live          (live_s1),
      .in_close_mask    (close_mask_s1),
      .in_open_mask     (open_mask_s1),
      .in_even          (even_s1),
      .in_odd           (odd_s1),
      .in_omega         (omega_s1),
      .in_split         (split_s1),
      .in_meta          (meta_s1),
      .out_live_q       (live_s5),
      .out_count_q      (count_s5),
      .out_close_count_q(close_count_s5),
      .out_open_count_q (open_count_s5),
      .out_omega_q      (root_omega_s5),
      .out_odd_q        (root_odd_s5),
      .out_lane_q       (root_lane_s5),
      .out_split_q      (split_s5),
      .out_meta_q       (meta_s5)
  );

  // root queue, inverters and error values
  logic [Picks-1:0]              value_valid;
  logic [Picks-1:0][TagBits-1:0] value_tag;
  logic [Picks-1:0][    N_W-1:0] value_offset;
  logic [Picks-1:0][   GF_M-1:0] value;

  crs_chien_roots #(
      .GF_M     (GF_M),
      .GF_POLY  (GF_POLY),
      .BEAT_SYMS(W),
      .TAG_BITS (TagBits)
  ) u_roots (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_live      (live_s5),
      .in_count     (count_s5),
      .in_omega     (root_omega_s5),
      .in_odd       (root_odd_s5),
      .in_lane      (root_lane_s5),
      .in_split     (split_s5),
      .in_close_base(meta_s5.close_base),
      .in_open_base (meta_s5.open_base),
      .in_close_tag (meta_s5.close_tag),
      .in_open_tag  (meta_s5.open_tag),
      .out_valid_q  (value_valid),
      .out_tag_q    (value_tag),
      .out_offset_q (value_offset),
      .out_value_q  (value)
  );

  // descriptors
  crs_chien_desc #(
      .GF_M     (GF_M),
      .BEAT_SYMS(W),
      .TAG_BITS (TagBits)
  ) u_desc (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_ctx_wr         (open),
      .in_ctx_tag        (tag_next_q),
      .in_ctx_prof       (head_ctx.prof),
      .in_ctx_entry      (head_ctx.entry),
      .in_ctx_deg        (head_deg),
      .in_ctx_prefail    (head_prefail),
      .in_row_live       (live_s5),
      .in_row_close_end  (meta_s5.close_end),
      .in_row_open       (meta_s5.open),
      .in_row_close_tag  (meta_s5.close_tag),
      .in_row_close_count(close_count_s5),
      .in_row_open_count (open_count_s5),
      .in_valid          (value_valid),
      .in_tag            (value_tag),
      .in_offset         (value_offset),
      .in_value          (value),
      .out_valid_q       (chien_queue_wr_valid_q),
      .out_entry_q       (chien_queue_wr_entry_q),
      .out_desc_q        (chien_queue_wr_desc_q)
  );

endmodule
