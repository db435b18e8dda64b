module crs_gf_inv
  import crs_gf_pkg::*;
#(
    parameter  int unsigned GF_M    = 10,
    parameter  int unsigned GF_POLY = 32'h409,
    // stages from in_a to out_inv_q
    localparam int unsigned Latency = GF_M - 1
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            in_valid,
    input  logic [GF_M-1:0] in_a,
    output logic            out_valid_q,
    output logic [GF_M-1:0] out_inv_q
);

  if (GF_M < 3 || GF_M > GF_W) begin : g_check
    $error("crs_gf_inv: GF_M out of range");
  end

  typedef logic [GF_M-1:0] sym_t;
  typedef sym_t [GF_M-1:0] columns_t;

  // columns of x -> x^(2^power)
  function automatic columns_t frobenius_columns(input int unsigned power);
    columns_t columns;
    for (int unsigned bit_idx = 0; bit_idx < GF_M; bit_idx++) begin
      columns[bit_idx] = GF_M'(gf_alpha_pow(longint'(bit_idx) << power, GF_M, GF_POLY));
    end
    return columns;
  endfunction

  function automatic sym_t apply_columns(input sym_t x, input columns_t columns);
    sym_t sum;
    sum = '0;
    for (int unsigned bit_idx = 0; bit_idx < GF_M; bit_idx++) begin
      if (x[bit_idx]) sum = sum ^ columns[bit_idx];
    end
    return sum;
  endfunction

  localparam columns_t SquareColumns = frobenius_columns(1);
  localparam columns_t FourthColumns = frobenius_columns(2);

  // a^(2^m - 2) is the product of a^2, a^4, ..., a^(2^(m-1)), so zero maps to zero
  logic [Latency-1:0] stage_valid_q;
  sym_t [Latency-1:0] stage_product_q;
  sym_t [Latency-2:0] stage_power_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[Latency-2:0], in_valid};
    end
  end

  // a^2 and a^4 are linear in a
  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage_product_q[0] <= apply_columns(in_a, SquareColumns);
      stage_power_q[0]   <= apply_columns(in_a, FourthColumns);
    end
  end

  // product stages, the last without a further power
  for (genvar stage = 1; stage < Latency; stage++) begin : g_stage
    always_ff @(posedge clk) begin
      if (stage_valid_q[stage-1]) begin
        stage_product_q[stage] <=
            GF_M'(gf_mul(stage_product_q[stage-1], stage_power_q[stage-1], GF_M, GF_POLY));
      end
    end

    if (stage < Latency - 1) begin : g_next
      always_ff @(posedge clk) begin
        if (stage_valid_q[stage-1]) begin
          stage_power_q[stage] <= apply_columns(stage_power_q[stage-1], SquareColumns);
        end
      end
    end
  end

  assign out_valid_q = stage_valid_q[Latency-1];
  assign out_inv_q   = stage_product_q[Latency-1];

endmodule
