module crs_erasure_pow
  import crs_gf_pkg::*;
#(
    parameter int unsigned GF_M    = 10,
    parameter int unsigned GF_POLY = 32'h409,
    parameter int unsigned COUNT   = 4,
    parameter int unsigned EXP_W   = 10,
    // exponent bits taken between two registers
    parameter int unsigned STEPS   = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                        in_valid,
    input logic [COUNT-1:0][EXP_W-1:0] in_exp,

    output logic [COUNT-1:0][GF_M-1:0] out_pow_q
);

  localparam int unsigned Latency = (EXP_W + STEPS - 1) / STEPS;

  typedef logic [GF_M-1:0] sym_t;
  typedef logic [COUNT-1:0][GF_M-1:0] pows_t;
  typedef logic [COUNT-1:0][EXP_W-1:0] exps_t;

  localparam gf_t XPowM = gf_xtime(gf_t'(1) << (GF_M - 1), GF_M, GF_POLY);

  // squaring spreads bit b to 2b, then folds the top terms back by x^m
  function automatic sym_t square(input sym_t value);
    logic [2*GF_M-2:0] wide;
    wide = '0;
    for (int unsigned bit_idx = 0; bit_idx < GF_M; bit_idx++) begin
      wide[2*bit_idx] = value[bit_idx];
    end
    return wide[GF_M-1:0] ^ GF_M'(gf_mul(gf_t'(wide[2*GF_M-2:GF_M]), XPowM, GF_M, GF_POLY));
  endfunction

  function automatic sym_t times_alpha(input sym_t value);
    return GF_M'(gf_xtime(gf_t'(value), GF_M, GF_POLY));
  endfunction

  // exponents move up by STEPS bits a stage, so every stage reads the top bits
  logic  stage_valid[  Latency];
  pows_t stage_pow  [Latency+1];
  exps_t stage_exp  [  Latency];

  assign stage_valid[0] = in_valid;
  assign stage_exp[0]   = in_exp;

  always_comb begin
    for (int unsigned index = 0; index < COUNT; index++) begin
      stage_pow[0][index] = sym_t'(1);
    end
  end

  for (genvar stage = 0; stage < Latency; stage++) begin : g_stage
    pows_t pow_next;

    // square and multiply, highest bit first
    always_comb begin
      pow_next = stage_pow[stage];
      for (int unsigned index = 0; index < COUNT; index++) begin
        for (int unsigned step = 0; step < STEPS; step++) begin
          if (stage * STEPS + step < EXP_W) begin
            pow_next[index] = square(pow_next[index]);
            if (stage_exp[stage][index][EXP_W-1-step]) begin
              pow_next[index] = times_alpha(pow_next[index]);
            end
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[stage]) begin
        stage_pow[stage+1] <= pow_next;
      end
    end

    if (stage + 1 < Latency) begin : g_exp
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stage_valid[stage+1] <= 1'b0;
        end else begin
          stage_valid[stage+1] <= stage_valid[stage];
        end
      end

      always_ff @(posedge clk) begin
        if (stage_valid[stage]) begin
          for (int unsigned index = 0; index < COUNT; index++) begin
            stage_exp[stage+1][index] <= stage_exp[stage][index] << STEPS;
          end
        end
      end
    end
  end

  assign out_pow_q = stage_pow[Latency];

endmodule
