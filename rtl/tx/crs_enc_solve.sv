module crs_enc_solve
  import crs_pkg::*;
  import crs_gf_pkg::*;
#(
    parameter  int unsigned GF_M    = 10,
    parameter  int unsigned GF_POLY = 32'h409,
    parameter  int unsigned FCR     = 1,
    parameter  int unsigned LANES   = 4,
    parameter  int unsigned CYCLES  = 10,
    parameter  int unsigned PAR     = PAR_MAX,
    localparam int unsigned DegW    = $clog2(PAR_MAX)
) (
    input logic clk,
    input logic rst_n,

    input logic                     syn_solve_valid_q,
    input logic [PAR-1:0][GF_M-1:0] syn_solve_syn_q,
    input logic [T_W-1:0]           syn_solve_t_q,

    output logic [LANES-1:0]           solve_insert_wr_valid_q,
    output logic [LANES-1:0][DegW-1:0] solve_insert_wr_deg_q,
    output logic [LANES-1:0][GF_M-1:0] solve_insert_wr_sym_q,
    output logic                       solve_insert_done_q
);

  localparam int unsigned CntW = $clog2(CYCLES);
  localparam int unsigned StepW = $clog2(CYCLES + 1);
  localparam int unsigned LoadW = $clog2(LANES + 1);
  localparam int unsigned ParW = $clog2(PAR_MAX + 1);
  localparam int unsigned EvalDegW = $clog2(LANES * CYCLES + 1);

  localparam int unsigned Order = (1 << GF_M) - 1;

  typedef logic [Order-1:0][GF_W-1:0] pow_tab_t;
  typedef logic [Order:0][GF_W-1:0] log_tab_t;
  typedef logic [PAR-1:0][LANES:0][GF_W-1:0] band_t;
  typedef logic [LANES-1:0][PAR-1:0][GF_W-1:0] point_t;
  typedef logic [T_MAX:0][PAR-1:0][GF_W-1:0] scale_t;
  typedef logic [LANES-1:0][PAR-1:0][LANES:0][GF_W-1:0] load_band_t;
  typedef logic [T_MAX:0][LoadW-1:0] load_tab_t;
  typedef logic [T_MAX:0][StepW-1:0] step_tab_t;
  typedef logic [GF_M-1:0][GF_M-1:0] cmat_t;
  typedef logic [LANES:0][GF_M-1:0][GF_M-1:0] band_mat_t;
  typedef logic [GF_M-1:0] sym_t;

  // field tables for the constants below
  function automatic pow_tab_t pow_table();
    pow_tab_t pow;
    gf_t acc;
    acc = gf_t'(1);
    for (int unsigned e = 0; e < Order; e++) begin
      pow[e] = acc;
      acc = gf_xtime(acc, GF_M, GF_POLY);
    end
    return pow;
  endfunction

  localparam pow_tab_t AlphaPow = pow_table();

  function automatic log_tab_t log_table();
    log_tab_t log_of;
    for (int unsigned value = 0; value <= Order; value++) log_of[value] = '0;
    for (int unsigned e = 0; e < Order; e++) log_of[AlphaPow[e]] = GF_W'(e);
    return log_of;
  endfunction

  localparam log_tab_t AlphaLog = log_table();

  function automatic gf_t apow(input longint exponent);
    longint reduced;
    reduced = exponent % longint'(Order);
    if (reduced < 0) reduced = reduced + longint'(Order);
    return AlphaPow[reduced];
  endfunction

  function automatic gf_t mul_apow(input gf_t value, input longint exponent);
    if (value == '0) return '0;
    return apow(longint'(AlphaLog[value]) + exponent);
  endfunction

  // row r of a constant multiplier holds the input bits that feed output bit r
  function automatic cmat_t cmul_matrix(input gf_t factor);
    cmat_t matrix;
    gf_t   column;
    for (int unsigned col = 0; col < GF_M; col++) begin
      column = mul_apow(factor, longint'(col));
      for (int unsigned row = 0; row < GF_M; row++) matrix[row][col] = column[row];
    end
    return matrix;
  endfunction

  function automatic band_mat_t band_matrices(input logic [LANES:0][GF_W-1:0] coef);
    band_mat_t matrices;
    for (int unsigned s = 0; s <= LANES; s++) matrices[s] = cmul_matrix(coef[s]);
    return matrices;
  endfunction

  function automatic sym_t cmul(input sym_t value, input cmat_t matrix);
    sym_t product;
    for (int unsigned row = 0; row < GF_M; row++) product[row] = ^(value & matrix[row]);
    return product;
  endfunction

  // band maps of q_j <- alpha^j (q_j + q_(j-1)), optionally after q_j <- alpha^j q_j
  function automatic band_t band_map(input int unsigned steps, input bit scale_first);
    band_t coef;
    band_t next;
    coef = '0;
    for (int unsigned j = 0; j < PAR; j++) begin
      coef[j][0] = scale_first ? apow(longint'(j)) : gf_t'(1);
    end
    for (int unsigned step = 0; step < steps; step++) begin
      next = '0;
      for (int unsigned j = 0; j < PAR; j++) begin
        for (int unsigned s = 0; s <= LANES; s++) begin
          next[j][s] = coef[j][s];
          if (s > 0 && j > 0) next[j][s] = next[j][s] ^ coef[j-1][s-1];
          next[j][s] = mul_apow(next[j][s], longint'(j));
        end
      end
      coef = next;
    end
    return coef;
  endfunction

  // alpha^-(l j) for the evaluation lanes and the lane stride
  function automatic point_t point_map(input int unsigned first);
    point_t pow;
    longint lane;
    for (int unsigned l = 0; l < LANES; l++) begin
      lane = longint'(first) + longint'(l);
      for (int unsigned j = 0; j < PAR; j++) pow[l][j] = apow(-lane * longint'(j));
    end
    return pow;
  endfunction

  // erasure locator of degrees 0 to 2t-1 and its Forney factors
  function automatic scale_t forney_map();
    scale_t factor;
    gf_t lambda[PAR_MAX+1];
    gf_t deriv;
    longint shift;
    factor = '0;
    for (int unsigned t = 1; t <= T_MAX; t++) begin
      for (int unsigned i = 0; i <= PAR_MAX; i++) lambda[i] = '0;
      lambda[0] = gf_t'(1);
      for (int unsigned d = 0; d < 2 * t; d++) begin
        for (int unsigned i = 2 * t; i > 0; i--) begin
          lambda[i] = lambda[i] ^ mul_apow(lambda[i-1], longint'(d));
        end
      end
      for (int unsigned d = 0; d < 2 * t && d < PAR; d++) begin
        deriv = '0;
        for (int unsigned i = 1; i <= 2 * t; i += 2) begin
          deriv = deriv ^ mul_apow(lambda[i], -longint'(d) * (longint'(i) - 1));
        end
        shift = longint'(d) * (1 - longint'(FCR)) + 2 * longint'(t) * longint'(FCR);
        factor[t][d] = apow(shift - longint'(AlphaLog[deriv]));
      end
    end
    return factor;
  endfunction

  function automatic load_band_t load_map();
    load_band_t band;
    for (int unsigned r = 0; r < LANES; r++) band[r] = band_map(r, 1'b1);
    return band;
  endfunction

  function automatic load_tab_t load_steps();
    load_tab_t steps;
    for (int unsigned t = 0; t <= T_MAX; t++) steps[t] = LoadW'((2 * t) % LANES);
    return steps;
  endfunction

  // start variants that some t needs
  function automatic logic [LANES-1:0] load_used();
    logic [LANES-1:0] used;
    used = '0;
    for (int unsigned t = 1; t <= T_MAX; t++) used[(2*t)%LANES] = 1'b1;
    return used;
  endfunction

  function automatic step_tab_t step_cycles();
    step_tab_t cycles;
    for (int unsigned t = 0; t <= T_MAX; t++) cycles[t] = StepW'((2 * t) / LANES);
    return cycles;
  endfunction

  localparam band_t StepBand = band_map(LANES, 1'b0);
  localparam load_band_t LoadBand = load_map();
  localparam point_t LanePow = point_map(0);
  localparam point_t FirstPow = point_map(1);
  localparam point_t StridePow = point_map(LANES);
  localparam scale_t ForneyFactor = forney_map();
  localparam load_tab_t LoadSteps = load_steps();
  localparam step_tab_t StepCycles = step_cycles();
  localparam logic [LANES-1:0] LoadUsed = load_used();

  // Forney factors in tables of FacRows values of t, so that no constant
  // table exceeds the 4,096 bits that synthesis keeps in logic
  localparam int unsigned FacRows = 8;
  localparam int unsigned FacRowW = $clog2(FacRows);
  localparam int unsigned FacGroups = (T_MAX + FacRows) / FacRows;
  localparam int unsigned FacGroupW = T_W - FacRowW;

  typedef logic [FacRows-1:0][PAR-1:0][GF_W-1:0] fac_group_t;

  function automatic fac_group_t fac_group(input int unsigned group);
    fac_group_t tab;
    tab = '0;
    for (int unsigned row = 0; row < FacRows; row++) begin
      if (group * FacRows + row <= T_MAX) tab[row] = ForneyFactor[group*FacRows+row];
    end
    return tab;
  endfunction

  if ($bits(fac_group_t) > 4096) begin : g_fac_check
    $error("crs_enc_solve: a Forney factor table exceeds 4,096 bits");
  end

  // the first cycle does 2t mod LANES steps and every later cycle LANES steps
  if ((LANES - 1) + LANES * (CYCLES - 1) < PAR || LANES * CYCLES < PAR) begin : g_bad_lanes
    $error("crs_enc_solve: LANES and CYCLES cannot cover PAR");
  end

  // omega engine
  logic                       om_active_q;
  logic [ CntW-1:0]           om_cnt_q;
  logic [StepW-1:0]           om_left_q;
  logic [  T_W-1:0]           om_t_q;
  logic [  PAR-1:0][GF_M-1:0] om_sym_q;
  logic [  PAR-1:0][GF_M-1:0] om_load;
  logic [  PAR-1:0][GF_M-1:0] om_step;
  logic                       om_step_en;
  logic                       om_handoff;
  logic [LoadW-1:0]           om_load_steps;

  assign om_load_steps = LoadSteps[syn_solve_t_q];
  assign om_step_en    = om_active_q && (om_left_q != '0);
  assign om_handoff    = om_active_q && (om_cnt_q == CntW'(CYCLES - 1));

  for (genvar j = 0; j < PAR; j++) begin : g_omega
    localparam band_mat_t StepMat = band_matrices(StepBand[j]);

    sym_t [LANES-1:0] load_sum;

    always_comb begin
      om_step[j] = '0;
      for (int unsigned s = 0; s <= LANES && s <= j; s++) begin
        om_step[j] = om_step[j] ^ cmul(om_sym_q[j-s], StepMat[s]);
      end
    end

    for (genvar r = 0; r < LANES; r++) begin : g_load
      localparam band_mat_t LoadMat = band_matrices(LoadBand[r][j]);

      if (LoadUsed[r]) begin : g_used
        always_comb begin
          load_sum[r] = '0;
          for (int unsigned s = 0; s <= r && s <= j; s++) begin
            load_sum[r] = load_sum[r] ^ cmul(syn_solve_syn_q[j-s], LoadMat[s]);
          end
        end
      end else begin : g_unused
        assign load_sum[r] = '0;
      end
    end

    assign om_load[j] = load_sum[om_load_steps];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      om_active_q <= 1'b0;
      om_cnt_q    <= '0;
      om_left_q   <= '0;
      om_t_q      <= '0;
    end else if (syn_solve_valid_q) begin
      om_active_q <= 1'b1;
      om_cnt_q    <= '0;
      om_left_q   <= StepCycles[syn_solve_t_q];
      om_t_q      <= syn_solve_t_q;
    end else if (om_active_q) begin
      om_active_q <= !om_handoff;
      om_cnt_q    <= om_cnt_q + 1'b1;
      om_left_q   <= om_left_q - StepW'(om_step_en);
    end
  end

  always_ff @(posedge clk) begin
    if (syn_solve_valid_q) om_sym_q <= om_load;
    else if (om_step_en) om_sym_q <= om_step;
  end

  // evaluation at alpha^-(d+1), LANES points a cycle
  logic                          ev_active_q;
  logic [    CntW-1:0]           ev_cnt_q;
  logic [EvalDegW-1:0]           ev_deg_q;
  logic [     T_W-1:0]           ev_t_q;
  logic [     PAR-1:0][GF_M-1:0] ev_term_q;
  logic [     PAR-1:0][GF_M-1:0] ev_load;
  logic [     PAR-1:0][GF_M-1:0] ev_step;
  logic [   LANES-1:0][GF_M-1:0] ev_lane;
  logic [   LANES-1:0]           ev_lane_valid;
  logic [    ParW-1:0]           ev_par;
  logic                          ev_last;

  assign ev_par  = ParW'(2 * om_t_q);
  assign ev_last = ev_active_q && (ev_cnt_q == CntW'(CYCLES - 1));

  sym_t [LANES-1:0][PAR-1:0] ev_term_pow;

  for (genvar j = 0; j < PAR; j++) begin : g_eval
    localparam cmat_t FirstMat = cmul_matrix(FirstPow[0][j]);
    localparam cmat_t StrideMat = cmul_matrix(StridePow[0][j]);

    assign ev_load[j] = (ParW'(j) < ev_par) ? cmul(om_sym_q[j], FirstMat) : '0;
    assign ev_step[j] = cmul(ev_term_q[j], StrideMat);

    for (genvar l = 0; l < LANES; l++) begin : g_pow
      localparam cmat_t LaneMat = cmul_matrix(LanePow[l][j]);

      assign ev_term_pow[l][j] = cmul(ev_term_q[j], LaneMat);
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_sum
    always_comb begin
      ev_lane[l] = '0;
      for (int unsigned j = 0; j < PAR; j++) ev_lane[l] = ev_lane[l] ^ ev_term_pow[l][j];
    end

    assign ev_lane_valid[l] = ev_active_q && ((ev_deg_q + EvalDegW'(l)) < EvalDegW'(2 * ev_t_q));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_active_q <= 1'b0;
      ev_cnt_q    <= '0;
      ev_deg_q    <= '0;
      ev_t_q      <= '0;
    end else if (om_handoff) begin
      ev_active_q <= 1'b1;
      ev_cnt_q    <= '0;
      ev_deg_q    <= '0;
      ev_t_q      <= om_t_q;
    end else if (ev_active_q) begin
      ev_active_q <= !ev_last;
      ev_cnt_q    <= ev_cnt_q + 1'b1;
      ev_deg_q    <= ev_deg_q + EvalDegW'(LANES);
    end
  end

  always_ff @(posedge clk) begin
    if (om_handoff) ev_term_q <= ev_load;
    else if (ev_active_q) ev_term_q <= ev_step;
  end

  // Forney factors of the codeword's t, taken at the handoff
  logic [FacGroups-1:0][ PAR-1:0][GF_W-1:0] fac_group_row;
  logic [      PAR-1:0][GF_W-1:0]           fac_row;
  logic [      PAR-1:0][GF_M-1:0]           ev_fac_q;

  for (genvar g = 0; g < FacGroups; g++) begin : g_fac
    localparam fac_group_t FacTab = fac_group(g);

    assign fac_group_row[g] = FacTab[om_t_q[FacRowW-1:0]];
  end

  always_comb begin
    fac_row = '0;
    for (int unsigned g = 0; g < FacGroups; g++) begin
      if (om_t_q[T_W-1:FacRowW] == FacGroupW'(g)) fac_row = fac_group_row[g];
    end
  end

  always_ff @(posedge clk) begin
    if (om_handoff) begin
      for (int unsigned d = 0; d < PAR; d++) ev_fac_q[d] <= GF_M'(fac_row[d]);
    end
  end

  // lane values with their Forney factors
  logic [LANES-1:0]           lane_valid_s3;
  logic                       lane_last_s3;
  logic [LANES-1:0][DegW-1:0] lane_deg_s3;
  logic [LANES-1:0][GF_M-1:0] lane_val_s3;
  logic [LANES-1:0][GF_M-1:0] lane_scale_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_s3 <= '0;
      lane_last_s3  <= 1'b0;
    end else begin
      lane_valid_s3 <= ev_lane_valid;
      lane_last_s3  <= ev_last;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic [DegW-1:0] lane_deg;

    assign lane_deg = DegW'(ev_deg_q + EvalDegW'(l));

    always_ff @(posedge clk) begin
      if (ev_lane_valid[l]) begin
        lane_deg_s3[l]   <= lane_deg;
        lane_val_s3[l]   <= ev_lane[l];
        lane_scale_s3[l] <= ev_fac_q[lane_deg];
      end
    end

    always_ff @(posedge clk) begin
      if (lane_valid_s3[l]) begin
        solve_insert_wr_deg_q[l] <= lane_deg_s3[l];
        solve_insert_wr_sym_q[l] <= GF_M'(gf_mul(
            GF_W'(lane_val_s3[l]), GF_W'(lane_scale_s3[l]), GF_M, GF_POLY
        ));
      end
    end
  end

  // parity writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_insert_wr_valid_q <= '0;
      solve_insert_done_q     <= 1'b0;
    end else begin
      solve_insert_wr_valid_q <= lane_valid_s3;
      solve_insert_done_q     <= lane_last_s3;
    end
  end

endmodule
