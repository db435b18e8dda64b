module crs_chase_eval
  import crs_pkg::*;
  import crs_gf_pkg::*;
#(
    parameter int unsigned GF_M      = 10,
    parameter int unsigned GF_POLY   = 32'h409,
    parameter int unsigned BEAT_SYMS = 48,
    parameter int unsigned T_LIMIT   = T_MAX
) (
    input  logic [    T_LIMIT:0][GF_M-1:0] in_coef,
    output logic [BEAT_SYMS-1:0]           out_root
);

  typedef logic [GF_M-1:0] sym_t;
  typedef sym_t [GF_M-1:0] cols_t;
  typedef cols_t [T_LIMIT:1] lane_cols_t;

  // columns of x -> x * alpha^exponent
  function automatic cols_t lane_alpha_cols(input longint exponent);
    cols_t cols;
    gf_t   column;
    column = gf_alpha_pow(exponent, GF_M, GF_POLY);
    for (int unsigned bit_idx = 0; bit_idx < GF_M; bit_idx++) begin
      cols[bit_idx] = GF_M'(column);
      column = gf_xtime(column, GF_M, GF_POLY);
    end
    return cols;
  endfunction

  function automatic sym_t lane_mul_cols(input sym_t x, input cols_t cols);
    sym_t acc;
    acc = '0;
    for (int unsigned bit_idx = 0; bit_idx < GF_M; bit_idx++) begin
      if (x[bit_idx]) acc = acc ^ cols[bit_idx];
    end
    return acc;
  endfunction

  function automatic lane_cols_t build_cols(input int unsigned lane);
    lane_cols_t cols;
    for (int unsigned term = 1; term <= T_LIMIT; term++) begin
      cols[term] = lane_alpha_cols(longint'(term) * longint'(lane));
    end
    return cols;
  endfunction

  // term k of lane l is scaled by alpha^(k l)
  for (genvar lane = 0; lane < BEAT_SYMS; lane++) begin : g_lane
    localparam lane_cols_t LaneCols = build_cols(lane);

    sym_t value;

    always_comb begin
      value = in_coef[0];
      for (int unsigned term = 1; term <= T_LIMIT; term++) begin
        value = value ^ lane_mul_cols(in_coef[term], LaneCols[term]);
      end
    end

    assign out_root[lane] = (value == '0);
  end

endmodule
