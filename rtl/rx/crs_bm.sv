module crs_bm
  import crs_pkg::*;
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

    input logic                           in_valid,
    input logic [      PAR-1:0][GF_M-1:0] in_syn,
    input logic [      T_W-1:0]           in_t,
    input logic [ERS_CNT_W-1:0]           in_rho = '0,
    input logic [    CTX_W-1:0]           in_ctx,

    output logic                       out_valid_q,
    output logic [  T_MAX:0][GF_M-1:0] out_lambda_q,
    output logic [T_MAX-1:0][GF_M-1:0] out_omega_q,
    output logic [  T_W-1:0]           out_len_q,
    output logic [CTX_W-1:0]           out_ctx_q
);

  // riBM array: 3t+1 cells, Lambda leaves at cells LambdaBase to LambdaBase+t
  localparam int unsigned TCap = PAR / 2;
  localparam int unsigned Cells = 3 * TCap + 1;
  localparam int unsigned Slots = STAGES * ITER_PER_STAGE;
  localparam int unsigned LambdaBase = 3 * TCap - Slots;
  localparam int unsigned LenW = $clog2(PAR + 1);
  localparam int unsigned IterW = $clog2(Slots + 1);
  localparam int unsigned CountW = (ITER_PER_STAGE > 1) ? $clog2(ITER_PER_STAGE) : 1;
  localparam int unsigned LenMax = (1 << T_W) - 1;

  // Omega = S * Lambda mod x^(2t), Horner over S with MacTerms products per coefficient
  localparam int unsigned OmegaLen = TCap;
  localparam int unsigned MacTerms = mac_terms();
  localparam int unsigned MacCycles = (OmegaLen + MacTerms - 1) / MacTerms;
  localparam int unsigned MacLen = MacCycles * MacTerms;
  localparam int unsigned MacCountW = (MacCycles > 1) ? $clog2(MacCycles) : 1;
  // read by the bound checker
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned BmLatency = Slots + MacCycles + 1;
  /* verilator lint_on UNUSEDPARAM */

  // fewest products a cycle that keep the latency within BM_LATENCY_MAX
  function automatic int unsigned mac_terms();
    for (int unsigned terms = 1; terms < OmegaLen; terms++) begin
      if ((OmegaLen + terms - 1) / terms <= ITER_PER_STAGE
          && Slots + (OmegaLen + terms - 1) / terms + 1 <= BM_LATENCY_MAX) begin
        return terms;
      end
    end
    return OmegaLen;
  endfunction

  if (PAR % 2 != 0 || TCap > T_MAX || Slots < PAR || Slots > 3 * TCap) begin : g_param_check
    $error("crs_bm: unsupported PAR, STAGES or ITER_PER_STAGE");
  end

  typedef logic [GF_M-1:0] sym_t;

  typedef struct packed {
    logic [Cells-1:0][GF_M-1:0]    delta;
    logic [Cells-1:0][GF_M-1:0]    theta;
    logic [GF_M-1:0]               gamma;
    logic [LenW-1:0]               len;
    logic [LenW-1:0]               steps;
    logic [T_W-1:0]                t;
    logic [OmegaLen-1:0][GF_M-1:0] syn;
    logic [CTX_W-1:0]              ctx;
  } ibm_state_t;

  // initial state, T_rho to T_2t-1 at the bottom of the array
  ibm_state_t                      init_state;
  logic       [ PAR-1:0][GF_M-1:0] init_syn;
  logic       [LenW-1:0]           init_steps;

  assign init_syn   = in_syn >> (GF_M * 32'(in_rho));
  assign init_steps = (32'(in_rho) < 32'({in_t, 1'b0})) ? LenW'({in_t, 1'b0}) - LenW'(in_rho) : '0;

  always_comb begin
    init_state = '0;
    for (int unsigned pos = 0; pos < PAR; pos++) begin
      if (LenW'(pos) < init_steps) begin
        init_state.delta[pos] = init_syn[pos];
      end
    end
    init_state.steps = init_steps;
    init_state.delta[3*TCap] = sym_t'(1);
    init_state.theta = init_state.delta;
    init_state.gamma = sym_t'(1);
    init_state.t = in_t;
    for (int unsigned index = 0; index < OmegaLen; index++) begin
      if (index < PAR) begin
        init_state.syn[index] = in_syn[index];
      end
    end
    init_state.ctx = in_ctx;
  end

  // folded iteration stages
  ibm_state_t stage_next[STAGES];
  logic       stage_done[STAGES];

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    logic                    busy;
    logic       [CountW-1:0] count;
    ibm_state_t              state;
    logic                    load;
    ibm_state_t              load_state;
    logic       [ IterW-1:0] iter;
    logic                    update;
    sym_t                    gain;
    sym_t                    disc;
    logic                    swap;
    sym_t                    gain_prod  [Cells];
    sym_t                    disc_prod  [Cells];

    if (stage == 0) begin : g_first
      assign load       = in_valid;
      assign load_state = init_state;
    end else begin : g_next
      assign load       = stage_done[stage-1];
      assign load_state = stage_next[stage-1];
    end

    // iterations past 2t - rho only shift the array down, so Lambda always leaves at LambdaBase
    assign iter = IterW'(stage * ITER_PER_STAGE) + IterW'(count);
    assign update = 32'(iter) < 32'(state.steps);
    assign gain = update ? state.gamma : sym_t'(1);
    assign disc = update ? state.delta[0] : '0;
    assign swap = (disc != '0) && ({state.len, 1'b0} <= (LenW + 1)'(iter));
    assign stage_done[stage] = busy && (count == CountW'(ITER_PER_STAGE - 1));

    for (genvar pos = 0; pos < Cells; pos++) begin : g_pos
      if (pos + 1 < Cells) begin : g_gain
        crs_gf_mul #(
            .GF_M   (GF_M),
            .GF_POLY(GF_POLY)
        ) u_gain_mul (
            .in_a       (gain),
            .in_b       (state.delta[pos+1]),
            .out_product(gain_prod[pos])
        );
      end else begin : g_top
        assign gain_prod[pos] = '0;
      end

      crs_gf_mul #(
          .GF_M   (GF_M),
          .GF_POLY(GF_POLY)
      ) u_disc_mul (
          .in_a       (disc),
          .in_b       (state.theta[pos]),
          .out_product(disc_prod[pos])
      );
    end

    always_comb begin
      stage_next[stage] = state;
      for (int unsigned pos = 0; pos < Cells; pos++) begin
        stage_next[stage].delta[pos] = gain_prod[pos] ^ disc_prod[pos];
      end
      if (swap) begin
        for (int unsigned pos = 0; pos + 1 < Cells; pos++) begin
          stage_next[stage].theta[pos] = state.delta[pos+1];
        end
        stage_next[stage].theta[Cells-1] = '0;
        stage_next[stage].gamma = state.delta[0];
        stage_next[stage].len = LenW'(iter) + LenW'(1) - state.len;
      end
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
        state <= load_state;
      end else if (busy) begin
        state <= stage_next[stage];
      end
    end
  end

  // evaluator: acc = x^MacTerms * acc + sum of the top syndromes times Lambda
  logic                           mac_load;
  logic                           mac_busy;
  logic [MacCountW-1:0]           mac_count;
  logic                           mac_done;
  logic [      T_MAX:0][GF_M-1:0] mac_lambda;
  logic [   MacLen-1:0][GF_M-1:0] mac_syn;
  sym_t                           mac_acc     [OmegaLen];
  sym_t                           mac_acc_next[OmegaLen];
  sym_t                           mac_prod    [OmegaLen] [MacTerms];
  logic [     LenW-1:0]           mac_len;
  logic [      T_W-1:0]           mac_t;
  logic [    CTX_W-1:0]           mac_ctx;

  assign mac_load = stage_done[STAGES-1];
  assign mac_done = mac_busy && (mac_count == MacCountW'(MacCycles - 1));

  for (genvar coef = 0; coef < OmegaLen; coef++) begin : g_coef
    for (genvar term = 0; term < MacTerms; term++) begin : g_term
      if (coef + term + 1 >= MacTerms) begin : g_mul
        crs_gf_mul #(
            .GF_M   (GF_M),
            .GF_POLY(GF_POLY)
        ) u_mac_mul (
            .in_a       (mac_syn[MacLen-1-term]),
            .in_b       (mac_lambda[coef+term+1-MacTerms]),
            .out_product(mac_prod[coef][term])
        );
      end else begin : g_none
        assign mac_prod[coef][term] = '0;
      end
    end
  end

  always_comb begin
    for (int unsigned coef = 0; coef < OmegaLen; coef++) begin
      mac_acc_next[coef] = (coef >= MacTerms) ? mac_acc[coef-MacTerms] : '0;
      for (int unsigned term = 0; term < MacTerms; term++) begin
        mac_acc_next[coef] = mac_acc_next[coef] ^ mac_prod[coef][term];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_busy  <= 1'b0;
      mac_count <= '0;
    end else begin
      if (mac_load) begin
        mac_busy  <= 1'b1;
        mac_count <= '0;
      end else if (mac_busy) begin
        mac_busy  <= !mac_done;
        mac_count <= mac_count + MacCountW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mac_load) begin
      for (int unsigned coef = 0; coef <= T_MAX; coef++) begin
        mac_lambda[coef] <= (coef <= TCap) ? stage_next[STAGES-1].delta[LambdaBase+coef] : '0;
      end
      for (int unsigned index = 0; index < MacLen; index++) begin
        mac_syn[index] <= (index < OmegaLen) ? stage_next[STAGES-1].syn[index] : '0;
      end
      for (int unsigned coef = 0; coef < OmegaLen; coef++) begin
        mac_acc[coef] <= '0;
      end
      mac_len <= stage_next[STAGES-1].len;
      mac_t   <= stage_next[STAGES-1].t;
      mac_ctx <= stage_next[STAGES-1].ctx;
    end else if (mac_busy) begin
      for (int unsigned index = 0; index < MacLen; index++) begin
        mac_syn[index] <= (index >= MacTerms) ? mac_syn[index-MacTerms] : '0;
      end
      mac_acc <= mac_acc_next;
    end
  end

  // results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= mac_done;
    end
  end

  always_ff @(posedge clk) begin
    if (mac_done) begin
      for (int unsigned coef = 0; coef <= T_MAX; coef++) begin
        out_lambda_q[coef] <= mac_lambda[coef];
      end
      out_omega_q <= '0;
      for (int unsigned coef = 0; coef < OmegaLen; coef++) begin
        out_omega_q[coef] <= ((T_W + 1)'(coef) < {mac_t, 1'b0}) ? mac_acc_next[coef] : '0;
      end
      // L can reach 2t = 32, one more than T_W holds, so it saturates and still exceeds t
      out_len_q <= ((T_W + 1)'(mac_len) > (T_W + 1)'(LenMax)) ? T_W'(LenMax) : T_W'(mac_len);
      out_ctx_q <= mac_ctx;
    end
  end

endmodule
