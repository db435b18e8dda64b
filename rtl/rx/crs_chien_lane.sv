module crs_chien_lane
  import crs_pkg::*;
  import crs_gf_pkg::*;
#(
    parameter int unsigned GF_M    = 10,
    parameter int unsigned GF_POLY = 32'h409,
    parameter int unsigned LANE    = 0,
    parameter int unsigned T_LIMIT = T_MAX
) (
    input logic clk,

    input logic                       in_en,
    input logic [T_LIMIT:0][GF_M-1:0] in_lambda,

    output logic [GF_M-1:0] out_even_q,
    output logic [GF_M-1:0] out_odd_q
);

  typedef logic [GF_M-1:0] sym_t;
  typedef sym_t [GF_M-1:0] columns_t;
  typedef logic [(T_LIMIT+1)*GF_M-1:0] lambda_bits_t;
  typedef lambda_bits_t [GF_M-1:0] lambda_masks_t;

  // columns of x -> x * c
  function automatic columns_t const_columns(input sym_t c);
    columns_t columns;
    columns[0] = c;
    for (int unsigned bit_idx = 1; bit_idx < GF_M; bit_idx++) begin
      columns[bit_idx] = GF_M'(gf_xtime(columns[bit_idx-1], GF_M, GF_POLY));
    end
    return columns;
  endfunction

  // output bit b of a lane sum is the parity of the input bits that mask b selects,
  // with term k scaled by alpha^(k * LANE)
  function automatic lambda_masks_t build_lambda_masks(input logic odd_terms);
    lambda_masks_t masks;
    columns_t columns;
    sym_t step;
    sym_t power;
    masks = '0;
    step  = GF_M'(gf_alpha_pow(longint'(LANE), GF_M, GF_POLY));
    power = GF_M'(1);
    for (int unsigned term = 0; term <= T_LIMIT; term++) begin
      columns = const_columns(power);
      if (term[0] == odd_terms) begin
        for (int unsigned bit_idx = 0; bit_idx < GF_M; bit_idx++) begin
          for (int unsigned out_bit = 0; out_bit < GF_M; out_bit++) begin
            masks[out_bit][term*GF_M+bit_idx] = columns[bit_idx][out_bit];
          end
        end
      end
      power = GF_M'(gf_mul(power, step, GF_M, GF_POLY));
    end
    return masks;
  endfunction

  localparam lambda_masks_t EvenMasks = build_lambda_masks(1'b0);
  localparam lambda_masks_t OddMasks = build_lambda_masks(1'b1);

  lambda_bits_t lambda;
  sym_t         even;
  sym_t         odd;

  assign lambda = in_lambda;

  always_comb begin
    for (int unsigned out_bit = 0; out_bit < GF_M; out_bit++) begin
      even[out_bit] = ^(lambda & EvenMasks[out_bit]);
      odd[out_bit]  = ^(lambda & OddMasks[out_bit]);
    end
  end

  always_ff @(posedge clk) begin
    if (in_en) begin
      out_even_q <= even;
      out_odd_q  <= odd;
    end
  end

endmodule
