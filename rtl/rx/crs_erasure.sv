module crs_erasure
  import crs_pkg::*;
  import crs_gf_pkg::*;
#(
    parameter int unsigned GF_M           = 10,
    parameter int unsigned GF_POLY        = 32'h409,
    parameter int unsigned PAR            = 32,
    parameter int unsigned STAGES         = 3,
    parameter int unsigned ITER_PER_STAGE = 11,
    parameter int unsigned CTX_W          = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                              in_valid,
    input logic        [  PAR-1:0][GF_M-1:0] in_syn,
    input crs_ers_in_t                       in_ers,
    input logic        [CTX_W-1:0]           in_ctx,

    output logic                           out_valid_q,
    output logic     [  PAR-1:0][GF_M-1:0] out_forney_q,
    output logic     [    PAR:0][GF_M-1:0] out_gamma_q,
    output crs_ers_t                       out_ers_q,
    output logic     [CTX_W-1:0]           out_ctx_q
);

  localparam int unsigned Slots = STAGES * ITER_PER_STAGE;
  localparam int unsigned PowSteps = 4;
  localparam int unsigned PowLatency = (N_W + PowSteps - 1) / PowSteps;
  localparam int unsigned IterW = $clog2(Slots);
  localparam int unsigned CountW = $clog2(ITER_PER_STAGE);
  localparam int unsigned BoundW = ERS_CNT_W + $clog2(ERS_RUNS);
  // read by the bound checker
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned ErsLatency = PowLatency + Slots;
  /* verilator lint_on UNUSEDPARAM */

  // Slot 0 of a codeword is left idle, so that the first locators, which leave the
  // exponentiator a cycle after the load, are in time for slot 1.
  if (PAR % 2 != 0 || PAR / 2 > T_MAX || PAR >= (1 << ERS_CNT_W) || Slots < PAR + 1
      || PowLatency < 2 || PowLatency > ITER_PER_STAGE) begin : g_param_check
    $error("crs_erasure: unsupported PAR, STAGES or ITER_PER_STAGE");
  end

  typedef logic [GF_M-1:0] sym_t;
  typedef logic [ERS_RUNS-1:0][GF_M-1:0] firsts_t;

  // codeword values that ride along with the steps
  typedef struct packed {
    logic [T_W-1:0]                  t;
    logic [ERS_CNT_W-1:0]            steps;
    logic [ERS_RUNS-1:0][BoundW-1:0] bound;
    crs_ers_t                        ers;
    logic [CTX_W-1:0]                ctx;
  } side_t;

  // the next locator along a run is alpha^-1 times the last
  localparam gf_t AlphaInv = gf_alpha_pow(-1, GF_M, GF_POLY);

  function automatic sym_t step_down(input sym_t value);
    return GF_M'(gf_mul(gf_t'(value), AlphaInv, GF_M, GF_POLY));
  endfunction

  // run bounds and exponents
  side_t                         in_side;
  logic  [ERS_RUNS-1:0][N_W-1:0] in_pow_exp;
  logic  [  BoundW-1:0]          in_bound;

  always_comb begin
    in_side     = '0;
    in_side.t   = in_ers.t;
    in_side.ctx = in_ctx;
    if (in_ers.used) begin
      in_side.steps = in_ers.ers.rho;
      in_side.ers   = in_ers.ers;
    end
    in_bound = '0;
    for (int unsigned run = 0; run < ERS_RUNS; run++) begin
      in_side.bound[run] = in_bound;
      in_bound = in_bound + BoundW'(in_ers.ers.runs[run].len);
    end
  end

  // offset j of a codeword of n symbols has the locator alpha^(n-1-j)
  always_comb begin
    for (int unsigned run = 0; run < ERS_RUNS; run++) begin
      in_pow_exp[run] = in_ers.n - N_W'(1) - in_ers.ers.runs[run].start;
    end
  end

  firsts_t pow_first_q;

  crs_erasure_pow #(
      .GF_M   (GF_M),
      .GF_POLY(GF_POLY),
      .COUNT  (ERS_RUNS),
      .EXP_W  (N_W),
      .STEPS  (PowSteps)
  ) u_pow (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_exp   (in_pow_exp),
      .out_pow_q(pow_first_q)
  );

  // codeword held until the steps start, a cycle before its first locators
  side_t                            hold_side_s1;
  logic  [       PAR-1:0][GF_M-1:0] hold_syn_s1;
  logic  [PowLatency-2:0]           hold_wait_q;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      hold_side_s1 <= in_side;
      hold_syn_s1  <= in_syn;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_wait_q <= '0;
    end else begin
      hold_wait_q <= (PowLatency - 1)'({hold_wait_q, in_valid});
    end
  end

  // folded steps, each multiplying Gamma and T by (1 + X x)
  side_t                       stage_side       [STAGES];
  firsts_t                     stage_first      [STAGES];
  sym_t                        stage_loc_next   [STAGES];
  logic    [  PAR:1][GF_M-1:0] stage_gamma_next [STAGES];
  logic    [PAR-1:0][GF_M-1:0] stage_forney_next[STAGES];
  logic                        stage_done       [STAGES];

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    // Gamma has degree at most the slot count so far, so early stages keep fewer terms
    localparam int unsigned GammaTop =
        (ITER_PER_STAGE * (stage + 1) - 1 < PAR) ? ITER_PER_STAGE * (stage + 1) - 1 : PAR;

    logic                           busy;
    logic  [  CountW-1:0]           count;
    logic                           load;
    side_t                          load_side;
    sym_t                           load_loc;
    logic  [  GammaTop:1][GF_M-1:0] load_gamma;
    logic  [     PAR-1:0][GF_M-1:0] load_forney;
    side_t                          side;
    sym_t                           loc;
    logic  [  GammaTop:1][GF_M-1:0] gamma;
    logic  [     PAR-1:0][GF_M-1:0] forney;
    logic  [   IterW-1:0]           iter;
    logic  [ERS_RUNS-1:0]           hit;
    logic  [  GammaTop:2][GF_M-1:0] gamma_prod;
    logic  [     PAR-1:1][GF_M-1:0] forney_prod;
    logic  [  GammaTop:1][GF_M-1:0] gamma_next;
    logic  [     PAR-1:0][GF_M-1:0] forney_next;

    if (stage == 0) begin : g_first
      assign load               = hold_wait_q[PowLatency-2];
      assign load_side          = hold_side_s1;
      assign load_loc           = '0;
      assign load_gamma         = '0;
      assign load_forney        = hold_syn_s1;
      assign stage_first[stage] = pow_first_q;
    end else begin : g_next
      firsts_t first;

      assign load               = stage_done[stage-1];
      assign load_side          = stage_side[stage-1];
      assign load_loc           = stage_loc_next[stage-1];
      assign load_gamma         = stage_gamma_next[stage-1][GammaTop:1];
      assign load_forney        = stage_forney_next[stage-1];
      assign stage_first[stage] = first;

      always_ff @(posedge clk) begin
        if (load) begin
          first <= stage_first[stage-1];
        end
      end
    end

    assign iter = IterW'(stage * ITER_PER_STAGE) + IterW'(count);
    assign stage_done[stage] = busy && (count == CountW'(ITER_PER_STAGE - 1));
    assign stage_side[stage] = side;

    // Locator of the next slot, that is of erasure number iter. An empty run has the bound of
    // the run after it, and the later run wins, so empty runs need no flag.
    always_comb begin
      for (int unsigned run = 0; run < ERS_RUNS; run++) begin
        hit[run] = side.bound[run] == BoundW'(iter);
      end
      stage_loc_next[stage] = '0;
      if (32'(iter) < 32'(side.steps)) begin
        stage_loc_next[stage] = step_down(loc);
        for (int unsigned run = 0; run < ERS_RUNS; run++) begin
          if (hit[run]) stage_loc_next[stage] = stage_first[stage][run];
        end
      end
    end

    for (genvar coef = 2; coef <= GammaTop; coef++) begin : g_gamma
      crs_gf_mul #(
          .GF_M   (GF_M),
          .GF_POLY(GF_POLY)
      ) u_gamma_mul (
          .in_a       (loc),
          .in_b       (gamma[coef-1]),
          .out_product(gamma_prod[coef])
      );
    end

    for (genvar coef = 1; coef < PAR; coef++) begin : g_forney
      crs_gf_mul #(
          .GF_M   (GF_M),
          .GF_POLY(GF_POLY)
      ) u_forney_mul (
          .in_a       (loc),
          .in_b       (forney[coef-1]),
          .out_product(forney_prod[coef])
      );
    end

    // Gamma_0 is always one, so the product into Gamma_1 is the locator itself
    always_comb begin
      gamma_next[1] = gamma[1] ^ loc;
      for (int unsigned coef = 2; coef <= GammaTop; coef++) begin
        gamma_next[coef] = gamma[coef] ^ gamma_prod[coef];
      end
      forney_next[0] = forney[0];
      for (int unsigned coef = 1; coef < PAR; coef++) begin
        forney_next[coef] = forney[coef] ^ forney_prod[coef];
      end
      stage_gamma_next[stage] = '0;
      stage_gamma_next[stage][GammaTop:1] = gamma_next;
      stage_forney_next[stage] = forney_next;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy  <= 1'b0;
        count <= '0;
      end else begin
        if (load) begin
          busy  <= 1'b1;
          count <= '0;
        end else if (busy) begin
          busy  <= !stage_done[stage];
          count <= count + CountW'(1);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (load) begin
        side   <= load_side;
        loc    <= load_loc;
        gamma  <= load_gamma;
        forney <= load_forney;
      end else if (busy) begin
        loc    <= stage_loc_next[stage];
        gamma  <= gamma_next;
        forney <= forney_next;
      end
    end
  end

  // results, T cut to 2t terms
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= stage_done[STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_done[STAGES-1]) begin
      out_gamma_q[0] <= sym_t'(1);
      out_gamma_q[PAR:1] <= stage_gamma_next[STAGES-1];
      for (int unsigned coef = 0; coef < PAR; coef++) begin
        out_forney_q[coef] <= ((T_W + 1)'(coef) < {stage_side[STAGES-1].t, 1'b0}) ?
            stage_forney_next[STAGES-1][coef] : '0;
      end
      out_ers_q <= stage_side[STAGES-1].ers;
      out_ctx_q <= stage_side[STAGES-1].ctx;
    end
  end

endmodule
