module crs_chase_pow
  import crs_pkg::*;
  import crs_gf_pkg::*;
#(
    parameter  int unsigned GF_M    = 10,
    parameter  int unsigned GF_POLY = 32'h409,
    parameter  longint      SCALE   = 1,
    localparam int unsigned ExpW    = N_W + 1
) (
    input logic clk,
    input logic rst_n,

    input logic            in_valid,
    input logic [ExpW-1:0] in_exp,

    output logic            out_valid_q,
    output logic [GF_M-1:0] out_pow_q
);

  localparam int unsigned LowW = 5;
  localparam int unsigned HighW = ExpW - LowW;

  typedef logic [GF_M-1:0] sym_t;
  typedef sym_t [(1<<LowW)-1:0] low_table_t;
  typedef sym_t [(1<<HighW)-1:0] high_table_t;

  // alpha^(SCALE * index) and alpha^(SCALE * index * 2^LowW)
  function automatic low_table_t build_low();
    low_table_t table_value;
    for (int unsigned index = 0; index < (1 << LowW); index++) begin
      table_value[index] = GF_M'(gf_alpha_pow(SCALE * longint'(index), GF_M, GF_POLY));
    end
    return table_value;
  endfunction

  function automatic high_table_t build_high();
    high_table_t table_value;
    for (int unsigned index = 0; index < (1 << HighW); index++) begin
      table_value[index] =
          GF_M'(gf_alpha_pow(SCALE * longint'(index) * longint'(1 << LowW), GF_M, GF_POLY));
    end
    return table_value;
  endfunction

  localparam low_table_t LowTable = build_low();
  localparam high_table_t HighTable = build_high();

  logic valid_s1;
  sym_t low_s1;
  sym_t high_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1    <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      valid_s1    <= in_valid;
      out_valid_q <= valid_s1;
    end
  end

  // table lookups
  always_ff @(posedge clk) begin
    if (in_valid) begin
      low_s1  <= LowTable[in_exp[LowW-1:0]];
      high_s1 <= HighTable[in_exp[ExpW-1:LowW]];
    end
  end

  // product of the two factors
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      out_pow_q <= GF_M'(gf_mul(low_s1, high_s1, GF_M, GF_POLY));
    end
  end

endmodule
