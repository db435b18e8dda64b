module crs_chase_win
  import crs_pkg::*;
  import crs_gf_pkg::*;
#(
    parameter  int unsigned GF_M      = 10,
    parameter  int unsigned GF_POLY   = 32'h409,
    parameter  int unsigned BEAT_SYMS = 48,
    parameter  int unsigned ETA_MAX   = 5,
    parameter  int unsigned FCR       = 1,
    parameter  int unsigned ROWS_W    = 5,
    parameter  int unsigned CTXS      = 4,
    parameter  int unsigned PAR       = PAR_MAX,
    localparam int unsigned CtxW      = $clog2(CTXS),
    localparam int unsigned CntW      = CtxW + 1,
    localparam int unsigned BaseW     = N_W + 1
) (
    input logic clk,
    input logic rst_n,

    // contexts whose search has finished, and the one being solved and walked
    input  logic         [   CntW-1:0]                      in_lane_cnt,
    output logic         [   CtxW-1:0]                      out_front_slot,
    input  logic                                            in_ok,
    input  logic         [ETA_MAX-1:0]                      in_pattern,
    input  logic         [    PAR-1:0][ GF_M-1:0]           in_syn,
    input  logic         [ETA_MAX-1:0][  PAR-1:0][GF_M-1:0] in_contrib,
    input  logic         [    T_W-1:0]                      in_t,
    input  logic         [  IDX_W-1:0]                      in_last_lane,
    input  logic         [ ROWS_W-1:0]                      in_rows,
    input  logic         [ETA_MAX-1:0][BaseW-1:0]           in_pos,
    input  logic         [ETA_MAX-1:0][ GF_M-1:0]           in_delta,
    input  logic         [      PAR:0][ GF_M-1:0]           in_gamma,
    // verilator lint_off UNUSEDSIGNAL
    // the hard context is not needed here
    input  crs_ers_ctx_t                                    in_ers,
    // verilator lint_on UNUSEDSIGNAL

    // every context, for the check and the merge
    // verilator lint_off UNUSEDSIGNAL
    // the check compares against the received syndromes that the solve pass derives from
    // T' and Gamma' of the front context, so these copies are left unread
    input logic         [CTXS-1:0][   PAR-1:0][GF_M-1:0] in_ctx_syn,
    input logic         [CTXS-1:0][     PAR:0][GF_M-1:0] in_ctx_gamma,
    // verilator lint_on UNUSEDSIGNAL
    input crs_ers_ctx_t [CTXS-1:0]                       in_ctx_ers,
    input logic         [CTXS-1:0][   T_W-1:0]           in_ctx_t,
    input crs_profile_t [CTXS-1:0]                       in_ctx_prof,
    input logic         [CTXS-1:0][QIDX_W-1:0]           in_ctx_entry,

    output logic       out_merge_valid_q,
    output crs_merge_t out_merge_q,
    input  logic       in_merge_ack,
    input  logic       in_merge_drop,
    output logic       out_done
);

  localparam int unsigned W = BEAT_SYMS;
  localparam int unsigned TLimit = PAR / 2;

  typedef logic [GF_M-1:0] sym_t;
  typedef sym_t [TLimit:0] poly_t;
  typedef sym_t [PAR-1:0] par_t;
  typedef sym_t [GF_M-1:0] cols_t;

  typedef enum logic [1:0] {
    FRONT_IDLE  = 2'd0,
    FRONT_SOLVE = 2'd1,
    FRONT_WALK  = 2'd2
  } state_e;

  function automatic cols_t alpha_cols(input longint exponent);
    cols_t cols;
    gf_t   column;
    column = gf_alpha_pow(exponent, GF_M, GF_POLY);
    for (int unsigned bit_idx = 0; bit_idx < GF_M; bit_idx++) begin
      cols[bit_idx] = GF_M'(column);
      column = gf_xtime(column, GF_M, GF_POLY);
    end
    return cols;
  endfunction

  function automatic sym_t mul_cols(input sym_t x, input cols_t cols);
    sym_t acc;
    acc = '0;
    for (int unsigned bit_idx = 0; bit_idx < GF_M; bit_idx++) begin
      if (x[bit_idx]) acc = acc ^ cols[bit_idx];
    end
    return acc;
  endfunction

  function automatic cols_t [TLimit:0] build_step();
    cols_t [TLimit:0] cols;
    for (int unsigned term = 0; term <= TLimit; term++) begin
      cols[term] = alpha_cols(longint'(term) * longint'(W));
    end
    return cols;
  endfunction

  localparam cols_t [TLimit:0] RowStep = build_step();

  state_e            state_q;
  logic   [CntW-1:0] front_cnt_q;
  logic   [     1:0] results;
  logic              start;
  logic              resolve;
  logic              solved;
  logic              products_done;
  logic              walk_end;
  logic              skip;
  logic              event_marker_q;
  logic   [     1:0] open_q;
  logic              taken;

  // A winner is solved as soon as the previous walk has ended, while at most two codewords are
  // past their marker and not yet merged. The check counts its results only from their
  // arrival, so the codewords whose marker is still inside the errata pipeline are counted
  // here as well. The new Omega' and Psi' replace the single copy that the errata pipeline
  // reads only after the solver, which alone takes more than PAR cycles, and both products,
  // while the last position of the previous walk reads them in its last Horner stage at most
  // TLimit + 1 cycles after the walk ends, so no position reads those of another codeword.
  assign out_front_slot = front_cnt_q[CtxW-1:0];
  assign start = (state_q == FRONT_IDLE) && (front_cnt_q != in_lane_cnt) &&
      (open_q != 2'd2) && (results != 2'd2);
  assign resolve = start && in_ok;
  assign skip = start && !in_ok;

  // test syndromes of the winning pattern, solved once more
  logic [PAR-1:0][GF_M-1:0] test_syn;

  always_comb begin
    test_syn = in_syn;
    for (int unsigned lrs = 0; lrs < ETA_MAX; lrs++) begin
      if (in_pattern[lrs]) begin
        for (int unsigned index = 0; index < PAR; index++) begin
          test_syn[index] = test_syn[index] ^ in_contrib[lrs][index];
        end
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // the lanes already checked the register length, no context is carried, terms past PAR / 2
  // are zero, and the solver's own evaluator is replaced by the products below
  logic [  T_MAX:0][GF_M-1:0] bm_lambda;
  logic [T_MAX-1:0][GF_M-1:0] bm_omega;
  logic [  T_W-1:0]           bm_len;
  logic                       bm_ctx;
  logic [  T_MAX:0][GF_M-1:0] psi_lambda;
  logic [  T_W-1:0]           omega_len;
  logic [  T_W-1:0]           psi_len;
  logic                       omega_ctx;
  logic                       psi_ctx;
  logic                       psi_valid;
  logic [  T_MAX:0][GF_M-1:0] keq_lambda;
  // verilator lint_on UNUSEDSIGNAL
  par_t                       keq_omega;
  par_t                       psi_product;

  crs_bm #(
      .GF_M          (GF_M),
      .GF_POLY       (GF_POLY),
      .PAR           (PAR),
      .STAGES        (1),
      .ITER_PER_STAGE(PAR),
      .CTX_W         (1)
  ) u_bm (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (resolve),
      .in_syn      (test_syn),
      .in_t        (in_t),
      .in_rho      (in_ers.ers.rho),
      .in_ctx      (1'b0),
      .out_valid_q (solved),
      .out_lambda_q(bm_lambda),
      .out_omega_q (bm_omega),
      .out_len_q   (bm_len),
      .out_ctx_q   (bm_ctx)
  );

  // evaluator Lambda' T'_p and errata locator Gamma' Lambda', both mod x^2t
  crs_key_equation #(
      .GF_M   (GF_M),
      .GF_POLY(GF_POLY),
      .PAR    (PAR),
      .CTX_W  (1)
  ) u_omega (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (solved),
      .in_lambda   (bm_lambda),
      .in_len      (bm_len),
      .in_forney   (test_syn),
      .in_t        (in_t),
      .in_ctx      (1'b0),
      .out_valid_q (products_done),
      .out_omega_q (keq_omega),
      .out_lambda_q(keq_lambda),
      .out_len_q   (omega_len),
      .out_ctx_q   (omega_ctx)
  );

  crs_key_equation #(
      .GF_M   (GF_M),
      .GF_POLY(GF_POLY),
      .PAR    (PAR),
      .CTX_W  (1)
  ) u_psi (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (solved),
      .in_lambda   (bm_lambda),
      .in_len      (bm_len),
      .in_forney   (in_gamma[PAR-1:0]),
      .in_t        (in_t),
      .in_ctx      (1'b0),
      .out_valid_q (psi_valid),
      .out_omega_q (psi_product),
      .out_lambda_q(psi_lambda),
      .out_len_q   (psi_len),
      .out_ctx_q   (psi_ctx)
  );

  // Received syndromes of the front context, S' = T' / Gamma' mod x^2t, are found one term a
  // cycle during the solve and kept per context, because the check compares in that domain.
  localparam int unsigned ConvW = $clog2(PAR);

  logic             conv_busy_q;
  logic [ConvW-1:0] conv_index_q;
  logic [ CtxW-1:0] conv_slot_q;
  par_t             conv_line_q;
  sym_t [  PAR-2:0] conv_hist_q;
  sym_t             conv_next;
  par_t [ CTXS-1:0] target_q;

  always_comb begin
    conv_next = conv_line_q[0];
    for (int unsigned term = 1; term < PAR; term++) begin
      conv_next = conv_next ^ GF_M'(gf_mul(in_gamma[term], conv_hist_q[term-1], GF_M, GF_POLY));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conv_busy_q  <= 1'b0;
      conv_index_q <= '0;
    end else if (resolve) begin
      conv_busy_q  <= 1'b1;
      conv_index_q <= '0;
    end else if (conv_busy_q) begin
      conv_busy_q  <= (conv_index_q != ConvW'(PAR - 1));
      conv_index_q <= conv_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (resolve) begin
      conv_slot_q <= out_front_slot;
      conv_line_q <= in_syn;
      conv_hist_q <= '0;
    end else if (conv_busy_q) begin
      conv_line_q <= {sym_t'(0), conv_line_q[PAR-1:1]};
      conv_hist_q <= {conv_hist_q[PAR-3:0], conv_next};
      target_q[conv_slot_q][conv_index_q] <= conv_next;
    end
  end

  // sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= FRONT_IDLE;
      front_cnt_q <= '0;
    end else begin
      unique case (state_q)
        FRONT_IDLE: begin
          if (resolve) begin
            state_q <= FRONT_SOLVE;
          end
        end
        FRONT_SOLVE: begin
          if (solved) begin
            state_q <= FRONT_WALK;
          end
        end
        FRONT_WALK: begin
          if (walk_end) begin
            state_q <= FRONT_IDLE;
          end
        end
        default: begin
          state_q <= FRONT_IDLE;
        end
      endcase
      if (skip || walk_end) begin
        front_cnt_q <= front_cnt_q + 1'b1;
      end
    end
  end

  // Evaluator and odd errata terms of the winner. The walk starts on the locator alone, and
  // its picks wait for these two products.
  par_t                         omega_q;
  logic  [TLimit-1:0][GF_M-1:0] psi_q;
  logic                         polys_ready_q;
  poly_t                        walk_lambda_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      polys_ready_q <= 1'b0;
    end else if (resolve) begin
      polys_ready_q <= 1'b0;
    end else if (products_done) begin
      polys_ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (products_done) begin
      omega_q <= keq_omega;
      for (int unsigned term = 0; term < TLimit; term++) begin
        psi_q[term] <= psi_product[2*term+1];
      end
    end
  end

  // walk over the codeword's symbols, one word at a time
  logic [ ROWS_W-1:0]        row_q;
  logic [  BaseW-1:0]        base_q;
  logic                      row_avail;
  logic                      load_row;
  logic [      W-1:0]        row_mask;
  logic [      W-1:0]        row_root;
  logic [ETA_MAX-1:0][W-1:0] row_flip;
  logic [      W-1:0]        row_any_flip;
  logic [      W-1:0]        row_erased;

  assign row_avail = (state_q == FRONT_WALK) && (row_q != in_rows);

  crs_chase_eval #(
      .GF_M     (GF_M),
      .GF_POLY  (GF_POLY),
      .BEAT_SYMS(W),
      .T_LIMIT  (TLimit)
  ) u_eval (
      .in_coef (walk_lambda_q),
      .out_root(row_root)
  );

  always_comb begin
    row_any_flip = '0;
    for (int unsigned lrs = 0; lrs < ETA_MAX; lrs++) begin
      logic [BaseW-1:0] delta;
      delta = in_pos[lrs] - base_q;
      for (int unsigned lane = 0; lane < W; lane++) begin
        row_flip[lrs][lane] = in_pattern[lrs] && (delta == BaseW'(lane));
      end
      row_any_flip = row_any_flip | row_flip[lrs];
    end
    for (int unsigned lane = 0; lane < W; lane++) begin
      row_mask[lane] = (row_q != in_rows - 1'b1) || (IDX_W'(lane) <= in_last_lane);
    end
  end

  // erased lanes of the row, from the runs of the front context
  always_comb begin
    row_erased = '0;
    for (int unsigned run = 0; run < ERS_RUNS; run++) begin
      logic signed [BaseW+1:0] first;
      logic signed [BaseW+1:0] last;
      first = $signed({2'b00, BaseW'(in_ers.ers.runs[run].start)}) - $signed({2'b00, base_q});
      last  = first + $signed((BaseW + 2)'(in_ers.ers.runs[run].len));
      for (int unsigned lane = 0; lane < W; lane++) begin
        if (in_ers.flags.used && ($signed(
                (BaseW + 2)'(lane)
            ) >= first) && ($signed(
                (BaseW + 2)'(lane)
            ) < last)) begin
          row_erased[lane] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q  <= '0;
      base_q <= '0;
    end else if (solved) begin
      row_q  <= '0;
      base_q <= '0;
    end else if (load_row) begin
      row_q  <= row_q + 1'b1;
      base_q <= base_q + BaseW'(W);
    end
  end

  always_ff @(posedge clk) begin
    if (solved) begin
      walk_lambda_q <= bm_lambda[TLimit:0];
    end else if (load_row) begin
      for (int unsigned term = 0; term <= TLimit; term++) begin
        walk_lambda_q[term] <= mul_cols(walk_lambda_q[term], RowStep[term]);
      end
    end
  end

  // picker: the lowest remaining position of the held row each cycle
  logic                      held_valid_q;
  logic [      W-1:0]        held_events_q;
  logic [      W-1:0]        held_root_q;
  logic [      W-1:0]        held_erased_q;
  logic [ETA_MAX-1:0][W-1:0] held_flip_q;
  logic [  BaseW-1:0]        held_base_q;
  logic [      W-1:0]        rest;
  logic [      W-1:0]        lowest;
  logic                      held_busy;
  logic                      pick;
  logic                      held_free;
  logic                      marker;

  assign held_busy = held_valid_q && (held_events_q != '0);
  assign pick = held_busy && polys_ready_q;
  assign rest = held_events_q & (held_events_q - 1'b1);
  assign lowest = held_events_q & ~rest;
  assign held_free = !held_busy || (pick && (rest == '0));
  assign load_row = row_avail && held_free;
  assign marker = ((state_q == FRONT_WALK) && (row_q == in_rows) && !held_busy) || skip;
  assign walk_end = marker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
    end else if (load_row) begin
      held_valid_q <= 1'b1;
    end else if (held_free) begin
      held_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_row) begin
      held_events_q <= (row_root & row_mask) | row_any_flip | row_erased;
      held_root_q   <= row_root & row_mask;
      held_erased_q <= row_erased;
      held_flip_q   <= row_flip;
      held_base_q   <= base_q;
    end else if (pick) begin
      held_events_q <= rest;
    end
  end

  // event of the picked position
  logic [$clog2(W)-1:0] pick_lane;
  logic                 pick_root;
  logic                 pick_erased;
  logic                 pick_flip;
  sym_t                 pick_delta;

  always_comb begin
    pick_lane   = '0;
    pick_root   = |(lowest & held_root_q);
    pick_erased = |(lowest & held_erased_q);
    pick_flip   = 1'b0;
    pick_delta  = '0;
    for (int unsigned lane = 0; lane < W; lane++) begin
      if (lowest[lane]) begin
        pick_lane = pick_lane | $clog2(W)'(lane);
      end
    end
    for (int unsigned lrs = 0; lrs < ETA_MAX; lrs++) begin
      if ((lowest & held_flip_q[lrs]) != '0) begin
        pick_flip  = 1'b1;
        pick_delta = pick_delta | in_delta[lrs];
      end
    end
  end

  typedef struct packed {
    logic [CtxW-1:0] slot;
    logic            nocand;
  } tag_t;

  logic             event_valid_q;
  tag_t             event_tag_q;
  logic [BaseW-1:0] event_pos_q;
  logic             event_root_q;
  logic             event_erased_q;
  logic             event_flip_q;
  sym_t             event_delta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q  <= 1'b0;
      event_marker_q <= 1'b0;
      event_tag_q    <= '0;
    end else begin
      event_valid_q  <= pick;
      event_marker_q <= marker;
      event_tag_q    <= '{slot: out_front_slot, nocand: skip};
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      event_pos_q <= held_base_q + BaseW'(pick_lane);
      event_root_q <= pick_root;
      event_erased_q <= pick_erased;
      event_flip_q <= pick_flip;
      event_delta_q <= pick_delta;
    end
  end

  // errata values
  logic             value_valid;
  logic             value_marker;
  tag_t             value_tag;
  logic [BaseW-1:0] value_pos;
  logic             value_root;
  logic             value_erased;
  logic             value_flip;
  sym_t             value_delta;
  sym_t             value;
  logic             value_zero;

  crs_chase_forney #(
      .GF_M       (GF_M),
      .GF_POLY    (GF_POLY),
      .FCR        (FCR),
      .TOKEN_TAG_W($bits(tag_t)),
      .T_LIMIT    (TLimit)
  ) u_forney (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_omega    (omega_q),
      .in_psi      (psi_q),
      .in_valid    (event_valid_q),
      .in_marker   (event_marker_q),
      .in_tag      (event_tag_q),
      .in_pos      (event_pos_q),
      .in_root     (event_root_q),
      .in_erased   (event_erased_q),
      .in_flip     (event_flip_q),
      .in_delta    (event_delta_q),
      .out_valid_q (value_valid),
      .out_marker_q(value_marker),
      .out_tag_q   (value_tag),
      .out_pos_q   (value_pos),
      .out_root_q  (value_root),
      .out_erased_q(value_erased),
      .out_flip_q  (value_flip),
      .out_delta_q (value_delta),
      .out_value_q (value),
      .out_zero_q  (value_zero)
  );

  // codewords from their marker to their merge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + 2'(marker) - 2'(taken);
    end
  end

  // changes summed into the syndromes, and the corrections list
  logic                       check_ready;
  logic                       check_ok;
  logic      [      CtxW-1:0] check_slot;
  logic      [CORR_CNT_W-1:0] check_ncorr;
  crs_corr_t [  CORR_MAX-1:0] check_corr;

  crs_chase_check #(
      .GF_M   (GF_M),
      .GF_POLY(GF_POLY),
      .FCR    (FCR),
      .CTXS   (CTXS),
      .PAR    (PAR),
      .ETA_MAX(ETA_MAX)
  ) u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_ctx_syn (target_q),
      .in_ctx_t   (in_ctx_t),
      .in_valid   (value_valid),
      .in_marker  (value_marker),
      .in_slot    (value_tag.slot),
      .in_nocand  (value_tag.nocand),
      .in_pos     (value_pos),
      .in_root    (value_root),
      .in_erased  (value_erased),
      .in_flip    (value_flip),
      .in_delta   (value_delta),
      .in_value   (value),
      .in_zero    (value_zero),
      .out_count_q(results),
      .out_ready  (check_ready),
      .out_ok     (check_ok),
      .out_slot   (check_slot),
      .out_ncorr  (check_ncorr),
      .out_corr   (check_corr),
      .in_pop     (taken)
  );

  // merge: the rescued word, or the hard failure once the search has completed
  logic      merge_open_q;
  logic      send;
  crs_desc_t merge_desc;

  assign send = check_ready && !merge_open_q;
  assign taken = merge_open_q && (in_merge_ack || in_merge_drop);
  assign out_done = taken;

  always_comb begin
    merge_desc = '0;
    merge_desc.prof = in_ctx_prof[check_slot];
    merge_desc.fail = !check_ok;
    merge_desc.rescued = check_ok;
    merge_desc.ers = in_ctx_ers[check_slot].flags;
    if (check_ok) begin
      merge_desc.ncorr = check_ncorr;
      for (int unsigned slot = 0; slot < CORR_MAX; slot++) begin
        if (CORR_CNT_W'(slot) < check_ncorr) begin
          merge_desc.corr[slot] = check_corr[slot];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_open_q      <= 1'b0;
      out_merge_valid_q <= 1'b0;
    end else begin
      out_merge_valid_q <= send;
      if (send) begin
        merge_open_q <= 1'b1;
      end else if (taken) begin
        merge_open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      out_merge_q <= '{entry: in_ctx_entry[check_slot], desc: merge_desc};
    end
  end

endmodule
