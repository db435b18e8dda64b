module crs_gf_mul
  import crs_gf_pkg::*;
#(
    parameter int unsigned GF_M    = 10,
    parameter int unsigned GF_POLY = 32'h409
) (
    input  logic [GF_M-1:0] in_a,
    input  logic [GF_M-1:0] in_b,
    output logic [GF_M-1:0] out_product
);

  localparam int unsigned WideW = 2 * GF_M - 1;

  typedef logic [GF_M-2:0][GF_M-1:0] fold_t;

  // x^(GF_M+j) reduced by the field polynomial
  function automatic fold_t fold_table();
    fold_t table_out;
    gf_t   power;
    power = gf_xtime(gf_t'(1) << (GF_M - 1), GF_M, GF_POLY);
    for (int unsigned j = 0; j < GF_M - 1; j++) begin
      table_out[j] = power[GF_M-1:0];
      power = gf_xtime(power, GF_M, GF_POLY);
    end
    return table_out;
  endfunction

  localparam fold_t Fold = fold_table();

  // carry-less product, then fold the high bits back
  function automatic logic [GF_M-1:0] multiply(input logic [GF_M-1:0] a, input logic [GF_M-1:0] b);
    logic [WideW-1:0] wide;
    logic [ GF_M-1:0] product;
    wide = '0;
    for (int unsigned k = 0; k < GF_M; k++) begin
      wide = wide ^ ((WideW'(a) << k) & {WideW{b[k]}});
    end
    product = wide[GF_M-1:0];
    for (int unsigned j = 0; j + 1 < GF_M; j++) begin
      product = product ^ (Fold[j] & {GF_M{wide[GF_M+j]}});
    end
    return product;
  endfunction

  assign out_product = multiply(in_a, in_b);

endmodule
