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

    // evaluator and odd terms of the errata locator of the winning pattern, held for the
    // whole codeword, term k of in_psi being coefficient 2k + 1
    input logic [2*T_LIMIT-1:0][GF_M-1:0] in_omega,
    input logic [  T_LIMIT-1:0][GF_M-1:0] in_psi,

    input logic                   in_valid,
    input logic                   in_marker,
    input logic [TOKEN_TAG_W-1:0] in_tag,
    input logic [      BaseW-1:0] in_pos,
    input logic                   in_root,
    input logic                   in_erased,
    input logic                   in_flip,
    input logic [       GF_M-1:0] in_delta,

    output logic                   out_valid_q,
    output logic                   out_marker_q,
    output logic [TOKEN_TAG_W-1:0] out_tag_q,
    output logic [      BaseW-1:0] out_pos_q,
    output logic                   out_root_q,
    output logic                   out_erased_q,
    output logic                   out_flip_q,
    output logic [       GF_M-1:0] out_delta_q,
    output logic [       GF_M-1:0] out_value_q,
    output logic                   out_zero_q
);

  localparam int unsigned Steps = T_LIMIT - 1;
  localparam int unsigned InvLatency = GF_M - 1;

  typedef logic [GF_M-1:0] sym_t;

  typedef struct packed {
    logic                   valid;
    logic                   marker;
    logic [TOKEN_TAG_W-1:0] tag;
    logic [BaseW-1:0]       pos;
    logic                   root;
    logic                   erased;
    logic                   flip;
    sym_t                   delta;
    logic                   zero;
  } token_t;

  function automatic sym_t mul(input sym_t a, input sym_t b);
    return GF_M'(gf_mul(a, b, GF_M, GF_POLY));
  endfunction

  // z^2, z^FCR and z^(FCR - 1) from the position, z = alpha^pos
  token_t token_s1;
  token_t token_s2;
  logic   square_valid;
  sym_t   square;
  sym_t   scale;
  sym_t   scale_low;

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
          erased: in_erased,
          flip: in_flip,
          delta: in_delta,
          zero: 1'b0
      };
      token_s2 <= token_s1;
    end
  end

  crs_chase_pow #(
      .GF_M   (GF_M),
      .GF_POLY(GF_POLY),
      .SCALE  (longint'(2))
  ) u_square (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_exp     (in_pos),
      .out_valid_q(square_valid),
      .out_pow_q  (square)
  );

  // verilator lint_off PINCONNECTEMPTY
  // the three powers share one valid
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

  crs_chase_pow #(
      .GF_M   (GF_M),
      .GF_POLY(GF_POLY),
      .SCALE  (longint'(FCR) - 1)
  ) u_scale_low (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_exp     (in_pos),
      .out_valid_q(),
      .out_pow_q  (scale_low)
  );
  // verilator lint_on PINCONNECTEMPTY

  // Horner steps in z^2: even and odd halves of omega, odd part of psi
  token_t [Steps:0] step_token_q;
  sym_t   [Steps:0] step_square_q;
  sym_t   [Steps:0] step_scale_q;
  sym_t   [Steps:0] step_scale_low_q;
  sym_t   [Steps:0] step_even_q;
  sym_t   [Steps:0] step_odd_q;
  sym_t   [Steps:0] step_psi_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_token_q <= '0;
    end else begin
      step_token_q[0] <= token_s2;
      for (int unsigned step = 1; step <= Steps; step++) begin
        step_token_q[step] <= step_token_q[step-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (square_valid) begin
      step_square_q[0]    <= square;
      step_scale_q[0]     <= scale;
      step_scale_low_q[0] <= scale_low;
      step_even_q[0]      <= in_omega[2*T_LIMIT-2];
      step_odd_q[0]       <= in_omega[2*T_LIMIT-1];
      step_psi_q[0]       <= in_psi[T_LIMIT-1];
    end
    for (int unsigned step = 1; step <= Steps; step++) begin
      if (step_token_q[step-1].valid) begin
        step_square_q[step] <= step_square_q[step-1];
        step_scale_q[step] <= step_scale_q[step-1];
        step_scale_low_q[step] <= step_scale_low_q[step-1];
        step_even_q[step] <= mul(
            step_even_q[step-1], step_square_q[step-1]
        ) ^ in_omega[2*(T_LIMIT-1-step)];
        step_odd_q[step] <= mul(
            step_odd_q[step-1], step_square_q[step-1]
        ) ^ in_omega[2*(T_LIMIT-1-step)+1];
        step_psi_q[step] <= mul(step_psi_q[step-1], step_square_q[step-1]) ^ in_psi[T_LIMIT-1-step];
      end
    end
  end

  // 1 / psi_odd(z) with z^FCR omega(z) / z alongside
  token_t                  last_token;
  sym_t                    last_psi;
  logic                    inv_valid;
  sym_t                    inv;
  token_t [InvLatency-1:0] side_token_q;
  sym_t   [InvLatency-1:0] side_num_q;

  assign last_token = step_token_q[Steps];
  assign last_psi   = step_psi_q[Steps];

  crs_gf_inv #(
      .GF_M   (GF_M),
      .GF_POLY(GF_POLY)
  ) u_inv (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (last_token.valid),
      .in_a       (last_psi),
      .out_valid_q(inv_valid),
      .out_inv_q  (inv)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_token_q <= '0;
    end else begin
      side_token_q[0] <= last_token;
      side_token_q[0].zero <= (last_psi == '0);
      for (int unsigned stage = 1; stage < InvLatency; stage++) begin
        side_token_q[stage] <= side_token_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (last_token.valid) begin
      side_num_q[0] <= mul(step_scale_low_q[Steps], step_even_q[Steps]) ^
          mul(step_scale_q[Steps], step_odd_q[Steps]);
    end
    for (int unsigned stage = 1; stage < InvLatency; stage++) begin
      if (side_token_q[stage-1].valid) begin
        side_num_q[stage] <= side_num_q[stage-1];
      end
    end
  end

  // errata value z^FCR omega(z) / psi_odd(z)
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
      out_pos_q    <= out_token.pos;
      out_root_q   <= out_token.root;
      out_erased_q <= out_token.erased;
      out_flip_q   <= out_token.flip;
      out_delta_q  <= out_token.delta;
      out_value_q  <= mul(side_num_q[InvLatency-1], inv);
      out_zero_q   <= out_token.zero;
    end
  end

endmodule
