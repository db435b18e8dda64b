module crs_chien_errata
  import crs_pkg::*;
  import crs_gf_pkg::*;
#(
    parameter int unsigned GF_M       = 10,
    parameter int unsigned GF_POLY    = 32'h409,
    parameter int unsigned FCR        = 1,
    parameter int unsigned PAR        = 32,
    // errata positions evaluated a cycle
    parameter int unsigned POINTS     = 3,
    // error roots taken a cycle
    parameter int unsigned ROOTS      = 2,
    // codewords between their input and the first evaluation stage
    parameter int unsigned SLOTS      = 4,
    parameter int unsigned ROOT_DEPTH = 32,
    parameter int unsigned CTX_W      = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                              in_cw_valid,
    input logic        [  PAR-1:0][GF_M-1:0] in_cw_omega,
    input logic        [    PAR:0][GF_M-1:0] in_cw_gamma,
    // Lambda has the solver's T_MAX + 1 terms, of which PAR / 2 + 1 are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        [  T_MAX:0][GF_M-1:0] in_cw_lambda,
    /* verilator lint_on UNUSEDSIGNAL */
    input crs_ers_in_t                       in_cw_ers,
    input logic        [CTX_W-1:0]           in_cw_ctx,

    input logic [ROOTS-1:0]          in_root_valid,
    input logic [ROOTS-1:0][N_W-1:0] in_root_offset,
    input logic                      in_root_end,

    output logic             [          POINTS-1:0]           out_valid_q,
    output logic             [          POINTS-1:0]           out_erased_q,
    output logic             [          POINTS-1:0][ N_W-1:0] out_offset_q,
    output logic             [          POINTS-1:0][GF_M-1:0] out_value_q,
    output logic                                              out_cw_valid_q,
    output crs_errata_fail_t                                  out_cw_fail_q,
    output logic             [           CTX_W-1:0]           out_cw_ctx_q,
    // roots taken from the root queue in the cycle before
    output logic             [$clog2(POINTS+1)-1:0]           out_root_taken_q
);

  localparam int unsigned TCap = PAR / 2;
  localparam int unsigned Steps = PAR / 2;
  localparam int unsigned Order = (1 << GF_M) - 1;
  localparam int unsigned ScaleExp = (FCR + Order - 1) % Order;
  localparam int unsigned PowSteps = 4;
  localparam int unsigned PowLatency = (GF_M + PowSteps - 1) / PowSteps;
  localparam int unsigned InvLatency = GF_M - 1;
  localparam int unsigned BoundW = ERS_CNT_W + $clog2(ERS_RUNS);
  localparam int unsigned SlotW = $clog2(SLOTS);
  localparam int unsigned RootW = $clog2(ROOT_DEPTH);
  localparam int unsigned CountW = ERS_CNT_W;
  localparam int unsigned PointW = $clog2(POINTS + 1);
  localparam int unsigned PushW = $clog2(ROOTS + 1);

  // stages counted from the issue register
  localparam int unsigned PowOut = 2 + PowLatency;
  localparam int unsigned HornerLast = PowOut + 1 + Steps;
  localparam int unsigned Combine = HornerLast + 1;
  localparam int unsigned Slope = Combine + 1;
  localparam int unsigned InvOut = Slope + InvLatency;
  // issue register to results, read by the bound checker
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned Latency = InvOut + 1;
  /* verilator lint_on UNUSEDPARAM */

  if (PAR < 4 || PAR % 2 != 0 || TCap > T_MAX || PAR >= (1 << ERS_CNT_W) || GF_M < 3
      || GF_M > SYM_W_MAX || POINTS < 1 || ROOTS < 1 || ROOTS > POINTS) begin : g_param_check
    $error("crs_chien_errata: unsupported PAR, POINTS, ROOTS or GF_M");
  end

  if (SLOTS < 2 || (SLOTS & (SLOTS - 1)) != 0 || ROOT_DEPTH < 2 * TCap
      || (ROOT_DEPTH & (ROOT_DEPTH - 1)) != 0) begin : g_depth_check
    $error("crs_chien_errata: SLOTS and ROOT_DEPTH must be powers of two, ROOT_DEPTH at least PAR");
  end

  typedef logic [GF_M-1:0] sym_t;
  typedef logic [POINTS-1:0][GF_M-1:0] syms_t;

  // a codeword waiting for its evaluation, polynomials apart from the issue fields
  typedef struct packed {
    logic [PAR-1:0][GF_M-1:0] omega;
    logic [PAR:0][GF_M-1:0]   gamma;
    logic [TCap:0][GF_M-1:0]  lambda;
  } coef_t;

  typedef struct packed {
    logic [ERS_CNT_W-1:0]               rho;
    logic [ERS_CNT_W-1:0]               budget;
    logic [GF_M-1:0]                    ncomp;
    logic [ERS_RUNS-1:0][BoundW-1:0]    bound;
    logic [ERS_RUNS-1:0][N_W-1:0]       start;
    logic [ERS_RUNS-1:0][ERS_CNT_W-1:0] len;
    logic [ERS_RUNS-1:0][N_W-1:0]       dstart;
    logic [ERS_RUNS-1:0][GF_M-1:0]      dexp;
    logic [CTX_W-1:0]                   ctx;
  } cw_t;

  // what a cycle of points carries down the pipeline
  typedef struct packed {
    logic                       first;
    logic                       last;
    logic                       excess;
    logic [CTX_W-1:0]           ctx;
    logic [POINTS-1:0]          valid;
    logic [POINTS-1:0]          erased;
    logic [POINTS-1:0]          on_erasure;
    logic [POINTS-1:0][N_W-1:0] offset;
  } side_t;

  localparam sym_t XPowM = sym_t'(gf_xtime(gf_t'(1) << (GF_M - 1), GF_M, GF_POLY));

  function automatic sym_t square(input sym_t value);
    logic [2*GF_M-2:0] wide;
    wide = '0;
    for (int unsigned bit_idx = 0; bit_idx < GF_M; bit_idx++) begin
      wide[2*bit_idx] = value[bit_idx];
    end
    return wide[GF_M-1:0] ^ GF_M'(gf_mul(gf_t'(wide[2*GF_M-2:GF_M]), gf_t'(XPowM), GF_M, GF_POLY));
  endfunction

  function automatic sym_t multiply(input sym_t a, input sym_t b);
    return GF_M'(gf_mul(gf_t'(a), gf_t'(b), GF_M, GF_POLY));
  endfunction

  // input, run bounds and the exponent X^-1 = alpha^(j + Order + 1 - n)
  logic                                prep_valid_q;
  cw_t                                 prep_q;
  cw_t                                 prep_cw;
  coef_t                               prep_coef_q;
  logic  [  BoundW-1:0]                in_bound;
  logic  [ERS_RUNS-1:0][ERS_CNT_W-1:0] in_len;

  always_comb begin
    in_bound = '0;
    prep_cw  = '0;
    for (int unsigned run = 0; run < ERS_RUNS; run++) begin
      in_len[run] = in_cw_ers.used ? in_cw_ers.ers.runs[run].len : '0;
      prep_cw.bound[run] = in_bound;
      prep_cw.start[run] = in_cw_ers.ers.runs[run].start;
      prep_cw.len[run] = in_len[run];
      in_bound = in_bound + BoundW'(in_len[run]);
    end
    prep_cw.rho = in_cw_ers.used ? in_cw_ers.ers.rho : '0;
    prep_cw.budget = {in_cw_ers.t, 1'b0};
    prep_cw.ncomp = GF_M'(0) - GF_M'(in_cw_ers.n);
    prep_cw.ctx = in_cw_ctx;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_valid_q <= 1'b0;
    end else begin
      prep_valid_q <= in_cw_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_cw_valid) begin
      prep_q <= prep_cw;
      prep_coef_q <= '{omega: in_cw_omega, gamma: in_cw_gamma, lambda: in_cw_lambda[TCap:0]};
    end
  end

  // erasure number i of run r has offset dstart[r] + i and exponent dexp[r] + i
  cw_t write_cw;

  always_comb begin
    write_cw = prep_q;
    for (int unsigned run = 0; run < ERS_RUNS; run++) begin
      write_cw.dstart[run] = prep_q.start[run] - N_W'(prep_q.bound[run]);
      write_cw.dexp[run]   = GF_M'(prep_q.start[run]) - GF_M'(prep_q.bound[run]) + prep_q.ncomp;
    end
  end

  // codeword queue, an entry held until the codeword is issued and its rows are loaded
  cw_t   [SLOTS-1:0] cw_q;
  coef_t [SLOTS-1:0] coef_q;
  logic  [  SlotW:0] cw_wr_q;
  logic  [  SlotW:0] cw_issue_q;
  logic  [  SlotW:0] cw_load_q;
  logic              load;

  always_ff @(posedge clk) begin
    if (prep_valid_q) begin
      cw_q[cw_wr_q[SlotW-1:0]]   <= write_cw;
      coef_q[cw_wr_q[SlotW-1:0]] <= prep_coef_q;
    end
  end

  // error roots in codeword order, and the root count of each codeword whose roots are closed
  logic [ROOT_DEPTH-1:0][   N_W-1:0] root_q;
  logic [       RootW:0]             root_wr_q;
  logic [       RootW:0]             root_rd_q;
  logic [       RootW:0]             root_level;
  logic [     PushW-1:0]             root_push;
  logic [    CountW-1:0]             open_count_q;
  logic [     SLOTS-1:0][CountW-1:0] count_q;
  logic [       SlotW:0]             count_wr_q;
  logic [       SlotW:0]             count_rd_q;

  always_comb begin
    root_push = '0;
    for (int unsigned root = 0; root < ROOTS; root++) begin
      root_push = root_push + PushW'(in_root_valid[root]);
    end
  end

  assign root_level = root_wr_q - root_rd_q;

  always_ff @(posedge clk) begin
    for (int unsigned root = 0; root < ROOTS; root++) begin
      if (in_root_valid[root]) begin
        root_q[root_wr_q[RootW-1:0]+RootW'(root)] <= in_root_offset[root];
      end
    end
    if (in_root_end) begin
      count_q[count_wr_q[SlotW-1:0]] <= open_count_q + CountW'(root_push);
    end
  end

  // issue, erasures first, then the roots that have arrived, up to 2t points a codeword
  // the issue reads the counts of the head, the next stage the rest of its entry
  // verilator lint_off UNUSEDSIGNAL
  cw_t               head;
  // verilator lint_on UNUSEDSIGNAL
  logic              head_valid;
  logic              count_known;
  logic [CountW-1:0] ers_done_q;
  logic [CountW-1:0] roots_done_q;
  logic [CountW-1:0] points_done_q;
  logic              started_q;
  logic [CountW-1:0] ers_left;
  logic [PointW-1:0] ers_now;
  logic [  CountW:0] roots_left;
  logic [PointW-1:0] roots_now;
  logic [PointW-1:0] roots_eval;
  logic [PointW-1:0] roots_taken;
  logic [CountW-1:0] eval_room;
  logic              finish_ready;
  logic              finish;
  logic              finished_q;
  logic              issue;

  assign head        = cw_q[cw_issue_q[SlotW-1:0]];
  assign head_valid  = cw_issue_q != cw_wr_q;
  assign count_known = count_rd_q != count_wr_q;

  always_comb begin
    logic [PointW-1:0] room;
    ers_left = head.rho - ers_done_q;
    ers_now  = (ers_left > CountW'(POINTS)) ? PointW'(POINTS) : PointW'(ers_left);
    if (count_known) begin
      roots_left = (CountW + 1)'(count_q[count_rd_q[SlotW-1:0]] - roots_done_q);
    end else begin
      roots_left = (CountW + 1)'(root_level);
    end
    room = PointW'(POINTS) - ers_now;
    roots_now = (roots_left > (CountW + 1)'(room)) ? room : PointW'(roots_left);
    eval_room = head.budget - points_done_q - CountW'(ers_now);
    roots_eval = (CountW'(roots_now) > eval_room) ? PointW'(eval_room) : roots_now;
    finish_ready = head_valid && count_known && (ers_left == CountW'(ers_now))
        && (roots_left == (CountW + 1)'(roots_now));
    finish = finish_ready && !finished_q;
    issue = head_valid && !(finish_ready && finished_q) && ((ers_now != '0) || (roots_now != '0)
        || finish);
  end

  // A codeword never finishes in the cycle after another, so its flags and the next ones leave
  // at least two cycles apart and the queue writes that follow them keep the same spacing.
  assign roots_taken = issue ? roots_now : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_wr_q          <= '0;
      cw_issue_q       <= '0;
      cw_load_q        <= '0;
      root_wr_q        <= '0;
      root_rd_q        <= '0;
      open_count_q     <= '0;
      count_wr_q       <= '0;
      count_rd_q       <= '0;
      ers_done_q       <= '0;
      roots_done_q     <= '0;
      points_done_q    <= '0;
      started_q        <= 1'b0;
      finished_q       <= 1'b0;
      out_root_taken_q <= '0;
    end else begin
      finished_q <= finish;
      out_root_taken_q <= roots_taken;
      cw_wr_q <= cw_wr_q + (SlotW + 1)'(prep_valid_q);
      cw_load_q <= cw_load_q + (SlotW + 1)'(load);
      root_wr_q <= root_wr_q + (RootW + 1)'(root_push);
      root_rd_q <= root_rd_q + (RootW + 1)'(issue ? roots_now : '0);
      if (in_root_end) begin
        open_count_q <= '0;
        count_wr_q   <= count_wr_q + (SlotW + 1)'(1);
      end else begin
        open_count_q <= open_count_q + CountW'(root_push);
      end
      if (finish) begin
        cw_issue_q    <= cw_issue_q + (SlotW + 1)'(1);
        count_rd_q    <= count_rd_q + (SlotW + 1)'(1);
        ers_done_q    <= '0;
        roots_done_q  <= '0;
        points_done_q <= '0;
        started_q     <= 1'b0;
      end else if (issue) begin
        ers_done_q    <= ers_done_q + CountW'(ers_now);
        roots_done_q  <= roots_done_q + CountW'(roots_now);
        points_done_q <= points_done_q + CountW'(ers_now) + CountW'(roots_eval);
        started_q     <= 1'b1;
      end
    end
  end

  // issue register, the counts of the cycle and where its points are read from
  logic              live_s0;
  logic              first_s0;
  logic              last_s0;
  logic              excess_s0;
  logic [ SlotW-1:0] head_s0;
  logic [ RootW-1:0] root_rd_s0;
  logic [CountW-1:0] ers_base_s0;
  logic [PointW-1:0] ers_now_s0;
  logic [POINTS-1:0] valid_s0;
  logic [POINTS-1:0] erased_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_s0 <= 1'b0;
    end else begin
      live_s0 <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      first_s0    <= !started_q;
      last_s0     <= finish;
      excess_s0   <= roots_eval != roots_now;
      head_s0     <= cw_issue_q[SlotW-1:0];
      root_rd_s0  <= root_rd_q[RootW-1:0];
      ers_base_s0 <= ers_done_q;
      ers_now_s0  <= ers_now;
      for (int unsigned point = 0; point < POINTS; point++) begin
        erased_s0[point] <= PointW'(point) < ers_now;
        valid_s0[point]  <= PointW'(point) < ers_now + roots_eval;
      end
    end
  end

  // Each point becomes an erasure number with its run or a root. The queue entry and the roots
  // read here are still held, because an entry or a root is freed only after the cycle that
  // issued it.
  // verilator lint_off UNUSEDSIGNAL
  cw_t                                 issued;
  // verilator lint_on UNUSEDSIGNAL
  logic                                live_s1;
  logic  [  POINTS-1:0][ERS_CNT_W-1:0] point_index;
  logic  [  POINTS-1:0][      N_W-1:0] point_dstart;
  syms_t                               point_dexp;
  logic  [  POINTS-1:0][      N_W-1:0] point_root;
  logic                                first_s1;
  logic                                last_s1;
  logic                                excess_s1;
  logic  [   CTX_W-1:0]                ctx_s1;
  logic  [  POINTS-1:0]                valid_s1;
  logic  [  POINTS-1:0]                erased_s1;
  logic  [  POINTS-1:0][ERS_CNT_W-1:0] index_s1;
  logic  [  POINTS-1:0][      N_W-1:0] dstart_s1;
  syms_t                               dexp_s1;
  logic  [  POINTS-1:0][      N_W-1:0] root_s1;
  logic  [ERS_RUNS-1:0][      N_W-1:0] start_s1;
  logic  [ERS_RUNS-1:0][ERS_CNT_W-1:0] len_s1;
  sym_t                                ncomp_s1;

  assign issued = cw_q[head_s0];

  always_comb begin
    logic [PointW-1:0] root_index;
    for (int unsigned point = 0; point < POINTS; point++) begin
      point_index[point]  = ers_base_s0 + ERS_CNT_W'(point);
      point_dstart[point] = issued.dstart[0];
      point_dexp[point]   = issued.dexp[0];
      for (int unsigned run = 1; run < ERS_RUNS; run++) begin
        if (BoundW'(point_index[point]) >= issued.bound[run]) begin
          point_dstart[point] = issued.dstart[run];
          point_dexp[point]   = issued.dexp[run];
        end
      end
      root_index = PointW'(point) - ers_now_s0;
      point_root[point] = root_q[root_rd_s0+RootW'(root_index)];
    end
  end

  always_ff @(posedge clk) begin
    if (live_s0) begin
      first_s1  <= first_s0;
      last_s1   <= last_s0;
      excess_s1 <= excess_s0;
      ctx_s1    <= issued.ctx;
      valid_s1  <= valid_s0;
      erased_s1 <= erased_s0;
      index_s1  <= point_index;
      dstart_s1 <= point_dstart;
      dexp_s1   <= point_dexp;
      root_s1   <= point_root;
      start_s1  <= issued.start;
      len_s1    <= issued.len;
      ncomp_s1  <= issued.ncomp;
    end
  end

  // offsets, exponents and roots that fall on an erased symbol
  logic live_q[InvOut+1];
  side_t [InvOut:2] side_q;
  side_t side_s2;
  syms_t exp_s2;
  syms_t exp_next;

  always_comb begin
    side_s2 = '{
        first: first_s1,
        last: last_s1,
        excess: excess_s1,
        ctx: ctx_s1,
        valid: valid_s1,
        erased: erased_s1,
        on_erasure: '0,
        offset: '0
    };
    for (int unsigned point = 0; point < POINTS; point++) begin
      if (erased_s1[point]) begin
        side_s2.offset[point] = dstart_s1[point] + N_W'(index_s1[point]);
        exp_next[point] = dexp_s1[point] + GF_M'(index_s1[point]);
      end else begin
        side_s2.offset[point] = root_s1[point];
        exp_next[point] = GF_M'(root_s1[point]) + ncomp_s1;
      end
      for (int unsigned run = 0; run < ERS_RUNS; run++) begin
        logic [N_W:0] distance;
        distance = {1'b0, root_s1[point]} - {1'b0, start_s1[run]};
        if (distance < (N_W + 1)'(len_s1[run])) begin
          side_s2.on_erasure[point] = !erased_s1[point];
        end
      end
    end
  end

  assign live_q[0] = live_s0;
  assign live_q[1] = live_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_s1 <= 1'b0;
      for (int unsigned stage = 2; stage <= InvOut; stage++) begin
        live_q[stage] <= 1'b0;
      end
    end else begin
      live_s1 <= live_s0;
      for (int unsigned stage = 2; stage <= InvOut; stage++) begin
        live_q[stage] <= live_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (live_s1) begin
      side_q[2] <= side_s2;
      exp_s2    <= exp_next;
    end
    for (int unsigned stage = 3; stage <= InvOut; stage++) begin
      if (live_q[stage-1]) begin
        side_q[stage] <= side_q[stage-1];
      end
    end
  end

  // X^-1 of every point
  syms_t pow_x;

  crs_erasure_pow #(
      .GF_M   (GF_M),
      .GF_POLY(GF_POLY),
      .COUNT  (POINTS),
      .EXP_W  (GF_M),
      .STEPS  (PowSteps)
  ) u_pow (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (live_q[2]),
      .in_exp   (exp_s2),
      .out_pow_q(pow_x)
  );

  // Horner over y = x^2, the even and odd halves of every polynomial apart
  logic  [Steps-1:0] stage_live;
  logic  [Steps-2:0] stage_first;
  syms_t [  Steps:0] stage_x;
  syms_t [  Steps:0] stage_y;
  syms_t [  Steps:0] stage_scale;
  logic              load_first;

  assign load = live_q[PowOut] && side_q[PowOut].first;
  assign load_first = side_q[PowOut].first;

  always_comb begin
    for (int unsigned stage = 0; stage < Steps; stage++) begin
      stage_live[stage] = live_q[PowOut+1+stage];
    end
    for (int unsigned stage = 0; stage + 1 < Steps; stage++) begin
      stage_first[stage] = side_q[PowOut+1+stage].first;
    end
  end

  always_ff @(posedge clk) begin
    if (live_q[PowOut]) begin
      stage_x[0] <= pow_x;
      for (int unsigned point = 0; point < POINTS; point++) begin
        stage_y[0][point] <= square(pow_x[point]);
      end
    end
    for (int unsigned stage = 1; stage <= Steps; stage++) begin
      if (live_q[PowOut+stage]) begin
        stage_x[stage] <= stage_x[stage-1];
        stage_y[stage] <= stage_y[stage-1];
      end
    end
  end

  // X^(1 - FCR) = x^ScaleExp, a square-and-multiply chain beside the Horner stages
  if (ScaleExp == 0) begin : g_no_scale
    assign stage_scale = '0;
  end else begin : g_scale
    syms_t [GF_M-1:0] power;
    syms_t [ Steps:1] scale;

    assign stage_scale = {scale, {POINTS{sym_t'(1)}}};

    always_ff @(posedge clk) begin
      if (live_q[PowOut]) begin
        power[0] <= pow_x;
      end
      for (int unsigned stage = 1; stage <= Steps; stage++) begin
        if (live_q[PowOut+stage]) begin
          for (int unsigned point = 0; point < POINTS; point++) begin
            if (stage <= GF_M && ScaleExp[stage-1]) begin
              scale[stage][point] <= multiply(stage_scale[stage-1][point], power[stage-1][point]);
            end else begin
              scale[stage][point] <= stage_scale[stage-1][point];
            end
            if (stage < GF_M) begin
              power[stage][point] <= square(power[stage-1][point]);
            end
          end
        end
      end
    end
  end

  // chains: Omega even and odd, Gamma even and odd, Lambda even and odd
  localparam int unsigned Chains = 6;
  localparam int unsigned ChainRows[Chains] = '{
      PAR / 2,
      PAR / 2,
      PAR / 2 + 1,
      PAR / 2,
      TCap / 2 + 1,
      (TCap + 1) / 2
  };

  syms_t [Chains-1:0] chain_acc;
  coef_t              load_coef;

  assign load_coef = coef_q[cw_load_q[SlotW-1:0]];

  for (genvar chain = 0; chain < Chains; chain++) begin : g_chain
    localparam int unsigned Rows = ChainRows[chain];

    logic [Rows-1:0][GF_M-1:0] rows;

    for (genvar row = 0; row < Rows; row++) begin : g_row
      if (chain < 2) begin : g_omega
        assign rows[row] = load_coef.omega[2*row+chain];
      end else if (chain < 4) begin : g_gamma
        assign rows[row] = load_coef.gamma[2*row+chain-2];
      end else begin : g_lambda
        assign rows[row] = load_coef.lambda[2*row+chain-4];
      end
    end

    crs_chien_errata_horner #(
        .GF_M   (GF_M),
        .GF_POLY(GF_POLY),
        .POINTS (POINTS),
        .STEPS  (Steps),
        .ROWS   (Rows)
    ) u_horner (
        .clk        (clk),
        .in_live    (live_q[PowOut]),
        .in_first   (load_first),
        .in_rows    (rows),
        .stage_live (stage_live),
        .stage_first(stage_first),
        .stage_y    (stage_y[Steps-1:0]),
        .out_acc_q  (chain_acc[chain])
    );
  end

  // Omega(x), and Gamma and Lambda' at an error root or Gamma' and Lambda at an erasure
  syms_t omega_c1;
  syms_t left_c1;
  syms_t right_c1;
  syms_t scale_c1;

  always_ff @(posedge clk) begin
    if (live_q[HornerLast]) begin
      for (int unsigned point = 0; point < POINTS; point++) begin
        sym_t product;
        product = multiply(
          stage_x[Steps][point],
          side_q[HornerLast].erased[point] ? chain_acc[5][point] : chain_acc[3][point]
        );
        omega_c1[point] <= chain_acc[0][point] ^ multiply(
            stage_x[Steps][point], chain_acc[1][point]
        );
        if (side_q[HornerLast].erased[point]) begin
          left_c1[point]  <= chain_acc[3][point];
          right_c1[point] <= chain_acc[4][point] ^ product;
        end else begin
          left_c1[point]  <= chain_acc[2][point] ^ product;
          right_c1[point] <= chain_acc[5][point];
        end
      end
      scale_c1 <= stage_scale[Steps];
    end
  end

  // Psi' and the numerator
  syms_t slope_c2;
  syms_t numerator_c2;

  always_ff @(posedge clk) begin
    if (live_q[Combine]) begin
      for (int unsigned point = 0; point < POINTS; point++) begin
        slope_c2[point] <= multiply(left_c1[point], right_c1[point]);
        numerator_c2[point] <= (ScaleExp == 0) ? omega_c1[point] : multiply(
            scale_c1[point], omega_c1[point]
        );
      end
    end
  end

  // failure rules of each point, beside the inverters
  logic [POINTS-1:0] slope_zero;
  logic [POINTS-1:0] root_zero;

  always_comb begin
    for (int unsigned point = 0; point < POINTS; point++) begin
      slope_zero[point] = side_q[Slope].valid[point] && (slope_c2[point] == '0);
      root_zero[point] = side_q[Slope].valid[point] && !side_q[Slope].erased[point]
          && (slope_c2[point] != '0) && (numerator_c2[point] == '0);
    end
  end

  syms_t                              inv_value;
  logic  [InvLatency-1:0][POINTS-1:0] wait_slope_zero;
  logic  [InvLatency-1:0][POINTS-1:0] wait_root_zero;
  syms_t [InvLatency-1:0]             wait_numerator;
  // the inverters keep their own valid, equal to the stage's
  // verilator lint_off UNUSEDSIGNAL
  logic  [    POINTS-1:0]             inv_valid;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar point = 0; point < POINTS; point++) begin : g_point
    crs_gf_inv #(
        .GF_M   (GF_M),
        .GF_POLY(GF_POLY)
    ) u_inv (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (live_q[Slope]),
        .in_a       (slope_c2[point]),
        .out_valid_q(inv_valid[point]),
        .out_inv_q  (inv_value[point])
    );
  end

  always_ff @(posedge clk) begin
    if (live_q[Slope]) begin
      wait_slope_zero[0] <= slope_zero;
      wait_root_zero[0]  <= root_zero;
      wait_numerator[0]  <= numerator_c2;
    end
    for (int unsigned stage = 1; stage < InvLatency; stage++) begin
      if (live_q[Slope+stage]) begin
        wait_slope_zero[stage] <= wait_slope_zero[stage-1];
        wait_root_zero[stage]  <= wait_root_zero[stage-1];
        wait_numerator[stage]  <= wait_numerator[stage-1];
      end
    end
  end

  // values, and the failure flags gathered over each codeword
  // first is read by the evaluation stages only
  // verilator lint_off UNUSEDSIGNAL
  side_t            out_side;
  // verilator lint_on UNUSEDSIGNAL
  crs_errata_fail_t fail_now;
  crs_errata_fail_t fail_acc_q;

  assign out_side = side_q[InvOut];

  always_comb begin
    fail_now = '{
        excess: out_side.excess,
        root_erased: |(out_side.valid & out_side.on_erasure),
        root_zero: |wait_root_zero[InvLatency-1],
        slope_zero: |wait_slope_zero[InvLatency-1]
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q    <= '0;
      out_cw_valid_q <= 1'b0;
      fail_acc_q     <= '0;
    end else begin
      out_valid_q    <= live_q[InvOut] ? out_side.valid : '0;
      out_cw_valid_q <= live_q[InvOut] && out_side.last;
      if (live_q[InvOut]) begin
        fail_acc_q <= out_side.last ? '0 : (fail_acc_q | fail_now);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (live_q[InvOut]) begin
      out_erased_q <= out_side.erased;
      out_offset_q <= out_side.offset;
      for (int unsigned point = 0; point < POINTS; point++) begin
        out_value_q[point] <= multiply(wait_numerator[InvLatency-1][point], inv_value[point]);
      end
      if (out_side.last) begin
        out_cw_fail_q <= fail_acc_q | fail_now;
        out_cw_ctx_q  <= out_side.ctx;
      end
    end
  end

endmodule
