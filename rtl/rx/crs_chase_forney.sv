module crs_chase_forney
  import crs_pkg::*;
  import crs_gf_pkg::*;
#(
    parameter  int unsigned GF_M        = 10,
    parameter  int unsigned GF_POLY     = 32'h409,
    parameter  int unsigned FCR         = 1,
    parameter  int unsigned TOKEN_TAG_W = 3,
    parameter  int unsigned T_LIMIT     = T_MAX,
    localparam int unsigned BaseW       = N_W + 1
) (
    input logic clk,
    input logic rst_n,

    // locator and evaluator of the winning pattern, held for the whole codeword
    input logic [  T_LIMIT:0][GF_M-1:0] in_lambda,
    input logic [T_LIMIT-1:0][GF_M-1:0] in_omega,

    input logic                   in_valid,
    input logic                   in_marker,
    input logic [TOKEN_TAG_W-1:0] in_tag,
    input logic [      BaseW-1:0] in_pos,
    input logic                   in_root,
    input logic                   in_flip,
    input logic [       GF_M-1:0] in_delta,

    output logic                   out_valid_q,
    output logic                   out_marker_q,
    output logic [TOKEN_TAG_W-1:0] out_tag_q,
    output logic [      BaseW-1:0] out_pos_q,
    output logic                   out_root_q,
    output logic                   out_flip_q,
    output logic [       GF_M-1:0] out_delta_q,
    output logic [       GF_M-1:0] out_value_q
);

  localparam int unsigned OmegaSteps = T_LIMIT - 1;
  localparam int unsigned LambdaSteps = T_LIMIT / 2 - 1;
  localparam int unsigned InvLatency = GF_M - 1;

  typedef logic [GF_M-1:0] sym_t;
  typedef sym_t [GF_M-1:0] cols_t;

  typedef struct packed {
    logic                   valid;
    logic                   marker;
    logic [TOKEN_TAG_W-1:0] tag;
    logic [BaseW-1:0]       pos;
    logic                   root;
    logic                   flip;
    sym_t                   delta;
  } token_t;


  function automatic sym_t mul(input sym_t a, input sym_t b);
    return GF_M'(gf_mul(a, b, GF_M, GF_POLY));
  endfunction

  function automatic cols_t square_cols();
    cols_t cols;
    for (int unsigned bit_idx = 0; bit_idx < GF_M; bit_idx++) begin
      cols[bit_idx] = GF_M'(gf_alpha_pow(longint'(2 * bit_idx), GF_M, GF_POLY));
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

  localparam cols_t SquareCols = square_cols();

  // z = alpha^pos and z^FCR from the position
  token_t token_s1;
  token_t token_s2;
  logic   point_valid;
  sym_t   point;
  sym_t   scale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_s1 <= '0;
      token_s2 <= '0;
    end else begin
      token_s1 <= '{
          valid: in_valid,
          marker: in_marker,
          tag: in_tag,
          pos: in_pos,
          root: in_root,
          flip: in_flip,
          delta: in_delta
      };
      token_s2 <= token_s1;
    end
  end

  crs_chase_pow #(
      .GF_M   (GF_M),
      .GF_POLY(GF_POLY),
      .SCALE  (longint'(1))
  ) u_point (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_exp     (in_pos),
      .out_valid_q(point_valid),
      .out_pow_q  (point)
  );

  // verilator lint_off PINCONNECTEMPTY
  // both powers share one valid
  crs_chase_pow #(
      .GF_M   (GF_M),
      .GF_POLY(GF_POLY),
      .SCALE  (longint'(FCR))
  ) u_scale (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_exp     (in_pos),
      .out_valid_q(),
      .out_pow_q  (scale)
  );
  // verilator lint_on PINCONNECTEMPTY

  // Horner steps: omega in z from its top term, the odd part of lambda in z^2
  token_t [OmegaSteps:0] step_token_q;
  sym_t   [OmegaSteps:0] step_point_q;
  sym_t   [OmegaSteps:0] step_square_q;
  sym_t   [OmegaSteps:0] step_scale_q;
  sym_t   [OmegaSteps:0] step_omega_q;
  sym_t   [OmegaSteps:0] step_lambda_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_token_q <= '0;
    end else begin
      step_token_q <= {step_token_q[OmegaSteps-1:0], token_s2};
    end
  end

  always_ff @(posedge clk) begin
    if (point_valid) begin
      step_point_q[0]  <= point;
      step_square_q[0] <= mul_cols(point, SquareCols);
      step_scale_q[0]  <= scale;
      step_omega_q[0]  <= in_omega[T_LIMIT-1];
      step_lambda_q[0] <= in_lambda[T_LIMIT-1];
    end
    for (int unsigned step = 1; step <= OmegaSteps; step++) begin
      if (step_token_q[step-1].valid) begin
        step_point_q[step] <= step_point_q[step-1];
        step_square_q[step] <= step_square_q[step-1];
        step_scale_q[step] <= step_scale_q[step-1];
        step_omega_q[step] <= mul(
            step_omega_q[step-1], step_point_q[step-1]
        ) ^ in_omega[T_LIMIT-1-step];
        if (step <= LambdaSteps) begin
          step_lambda_q[step] <= mul(step_lambda_q[step-1], step_square_q[step-1]) ^
              in_lambda[T_LIMIT-1-2*step];
        end else if (step == LambdaSteps + 1) begin
          step_lambda_q[step] <= mul(step_lambda_q[step-1], step_point_q[step-1]);
        end else begin
          step_lambda_q[step] <= step_lambda_q[step-1];
        end
      end
    end
  end

  // 1 / lambda_odd(z) with z^FCR omega(z) alongside
  token_t last_token;
  sym_t last_scale;
  sym_t last_omega;
  sym_t last_lambda;
  logic inv_valid;
  sym_t inv;
  token_t [InvLatency-1:0] side_token_q;
  sym_t [InvLatency-1:0] side_num_q;

  assign last_token  = step_token_q[OmegaSteps];
  assign last_scale  = step_scale_q[OmegaSteps];
  assign last_omega  = step_omega_q[OmegaSteps];
  assign last_lambda = step_lambda_q[OmegaSteps];

  crs_gf_inv #(
      .GF_M   (GF_M),
      .GF_POLY(GF_POLY)
  ) u_inv (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (last_token.valid),
      .in_a       (last_lambda),
      .out_valid_q(inv_valid),
      .out_inv_q  (inv)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_token_q <= '0;
    end else begin
      side_token_q[0] <= last_token;
      for (int unsigned stage = 1; stage < InvLatency; stage++) begin
        side_token_q[stage] <= side_token_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (last_token.valid) begin
      side_num_q[0] <= mul(last_scale, last_omega);
    end
    for (int unsigned stage = 1; stage < InvLatency; stage++) begin
      if (side_token_q[stage-1].valid) begin
        side_num_q[stage] <= side_num_q[stage-1];
      end
    end
  end

  // error value z^FCR omega(z) / lambda_odd(z)
  token_t out_token;

  assign out_token = side_token_q[InvLatency-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_marker_q <= 1'b0;
      out_tag_q    <= '0;
    end else begin
      out_valid_q  <= out_token.valid;
      out_marker_q <= out_token.marker;
      out_tag_q    <= out_token.tag;
    end
  end

  always_ff @(posedge clk) begin
    if (inv_valid) begin
      out_pos_q   <= out_token.pos;
      out_root_q  <= out_token.root;
      out_flip_q  <= out_token.flip;
      out_delta_q <= out_token.delta;
      out_value_q <= mul(side_num_q[InvLatency-1], inv);
    end
  end

endmodule
