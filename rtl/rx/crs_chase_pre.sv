module crs_chase_pre
  import crs_pkg::*;
  import crs_gf_pkg::*;
#(
    parameter  int unsigned GF_M    = 10,
    parameter  int unsigned GF_POLY = 32'h409,
    parameter  int unsigned FCR     = 1,
    parameter  int unsigned ETA_MAX = 5,
    parameter  int unsigned PAR     = PAR_MAX,
    localparam int unsigned ColW    = $clog2(PAR + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                         in_start,
    input logic [    N_W-1:0]           in_n,
    input logic [ETA_MAX-1:0][ N_W-1:0] in_offset,
    input logic [ETA_MAX-1:0][GF_M-1:0] in_delta,
    input logic [    PAR-1:0][GF_M-1:0] in_syn,
    input logic [      PAR:0][GF_M-1:0] in_gamma,

    output logic                         out_col_valid_q,
    output logic [   ColW-1:0]           out_col_q,
    output logic [   GF_M-1:0]           out_syn_q,
    output logic [   GF_M-1:0]           out_gamma_q,
    output logic [ETA_MAX-1:0][GF_M-1:0] out_contrib_q,
    output logic                         out_done_q
);

  localparam int unsigned ExpW = N_W + 1;
  localparam int unsigned SynW = $clog2(PAR);
  localparam int unsigned Sources = ETA_MAX + 1;
  localparam longint FcrScale = -longint'(FCR);

  typedef logic [GF_M-1:0] sym_t;

  function automatic sym_t mul(input sym_t a, input sym_t b);
    return GF_M'(gf_mul(a, b, GF_M, GF_POLY));
  endfunction

  // source 0 is the received word, at exponent n - 1; source e + 1 is LRS e
  logic [Sources-1:0][ExpW-1:0] exponent;

  always_comb begin
    exponent[0] = ExpW'(in_n) - ExpW'(1);
    for (int unsigned lrs = 0; lrs < ETA_MAX; lrs++) begin
      exponent[lrs+1] = ExpW'(in_offset[lrs]);
    end
  end

  // step alpha^-x and first factor alpha^(-FCR x) of every source
  // verilator lint_off UNUSEDSIGNAL
  // every power shares the valid of source 0
  logic [Sources-1:0] step_valid;
  // verilator lint_on UNUSEDSIGNAL
  sym_t [Sources-1:0] step_pow;
  sym_t [Sources-1:0] first_pow;

  for (genvar source = 0; source < Sources; source++) begin : g_source
    crs_chase_pow #(
        .GF_M   (GF_M),
        .GF_POLY(GF_POLY),
        .SCALE  (-longint'(1))
    ) u_step (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (in_start),
        .in_exp     (exponent[source]),
        .out_valid_q(step_valid[source]),
        .out_pow_q  (step_pow[source])
    );

    // verilator lint_off PINCONNECTEMPTY
    // every power shares the valid of source 0
    crs_chase_pow #(
        .GF_M   (GF_M),
        .GF_POLY(GF_POLY),
        .SCALE  (FcrScale)
    ) u_first (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (in_start),
        .in_exp     (exponent[source]),
        .out_valid_q(),
        .out_pow_q  (first_pow[source])
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  // column cursor, PAR + 1 columns for the erasure locator
  logic            run_q;
  logic [ColW-1:0] col_q;
  logic            load;
  logic            last_col;

  assign load = step_valid[0];
  assign last_col = run_q && (col_q == ColW'(PAR));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      col_q <= '0;
    end else if (load) begin
      run_q <= 1'b1;
      col_q <= '0;
    end else if (run_q) begin
      run_q <= !last_col;
      col_q <= col_q + 1'b1;
    end
  end

  // stage 1: beta^(FCR + i) and beta^i scale column i of T and Gamma
  sym_t               beta_q;
  sym_t               syn_chain_q;
  sym_t               gamma_chain_q;
  sym_t [ETA_MAX-1:0] flip_step_q;
  sym_t [ETA_MAX-1:0] flip_first_q;
  logic               valid_s1;
  logic               last_s1;
  logic [   ColW-1:0] col_s1;
  sym_t               syn_s1;
  sym_t               gamma_s1;

  always_ff @(posedge clk) begin
    if (load) begin
      beta_q        <= step_pow[0];
      syn_chain_q   <= first_pow[0];
      gamma_chain_q <= sym_t'(1);
      for (int unsigned lrs = 0; lrs < ETA_MAX; lrs++) begin
        flip_step_q[lrs]  <= step_pow[lrs+1];
        flip_first_q[lrs] <= mul(in_delta[lrs], first_pow[lrs+1]);
      end
    end else if (run_q) begin
      syn_chain_q   <= mul(syn_chain_q, beta_q);
      gamma_chain_q <= mul(gamma_chain_q, beta_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      last_s1  <= 1'b0;
    end else begin
      valid_s1 <= run_q;
      last_s1  <= last_col;
    end
  end

  always_ff @(posedge clk) begin
    if (run_q) begin
      col_s1   <= col_q;
      syn_s1   <= (col_q < ColW'(PAR)) ? mul(in_syn[SynW'(col_q)], syn_chain_q) : '0;
      gamma_s1 <= mul(in_gamma[col_q], gamma_chain_q);
    end
  end

  // stage 2: Q_i = alpha^-q Q_(i-1) + Gamma'_i for every flip
  // A flip adds d z^-(FCR + i) to S'_i, so its share of T'_i is d z^-FCR Q_i with z = alpha^q.
  sym_t [ETA_MAX-1:0] horner_q;
  logic               valid_s2;
  logic               last_s2;
  logic [   ColW-1:0] col_s2;
  sym_t               syn_s2;
  sym_t               gamma_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      last_s2  <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      last_s2  <= last_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      horner_q <= '0;
    end else if (valid_s1) begin
      for (int unsigned lrs = 0; lrs < ETA_MAX; lrs++) begin
        horner_q[lrs] <= mul(horner_q[lrs], flip_step_q[lrs]) ^ gamma_s1;
      end
    end
    if (valid_s1) begin
      col_s2   <= col_s1;
      syn_s2   <= syn_s1;
      gamma_s2 <= gamma_s1;
    end
  end

  // stage 3: contributions d z^-FCR Q_i
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_col_valid_q <= 1'b0;
      out_done_q      <= 1'b0;
    end else begin
      out_col_valid_q <= valid_s2;
      out_done_q      <= last_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      out_col_q   <= col_s2;
      out_syn_q   <= syn_s2;
      out_gamma_q <= gamma_s2;
      for (int unsigned lrs = 0; lrs < ETA_MAX; lrs++) begin
        out_contrib_q[lrs] <= mul(flip_first_q[lrs], horner_q[lrs]);
      end
    end
  end

endmodule
