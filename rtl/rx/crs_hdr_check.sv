module crs_hdr_check
  import crs_pkg::*;
#(
    parameter  int unsigned ROWS    = HDR_ROWS_MAX,
    parameter  int unsigned BITS    = HDR_BITS_MAX,
    parameter  int unsigned M_LIMIT = HDR_M_MAX,
    localparam int unsigned Syms    = (1 << M_LIMIT) - 1
) (
    input logic clk,

    input logic                             start,
    input logic [     BITS-1:0]             word_hard,
    input logic [     BITS-1:0][CONF_W-1:0] word_conf,
    input logic [     ROWS-1:0][  BITS-1:0] h_rows,
    input logic [HDR_BIT_W-1:0]             word_bits,
    input logic [HDR_PAR_W-1:0]             parity_bits,
    input logic [  HDR_M_W-1:0]             m,

    output logic                                       codeword_q,
    output logic [Syms-1:0][  M_LIMIT-1:0]             sym_hard_q,
    output logic [Syms-1:0][  M_LIMIT-1:0][CONF_W-1:0] sym_conf_q,
    output logic [Syms-1:0][HDR_SUM_W-1:0]             sym_sum_q
);

  localparam int unsigned Bits = BITS;
  localparam int unsigned MMin = 2;

  // bits outside the header are dropped
  logic [Bits-1:0]             hard;
  // verilator lint_off UNUSEDSIGNAL
  // the widest full-length code leaves the top confidences out
  logic [Bits-1:0][CONF_W-1:0] conf;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int unsigned b = 0; b < Bits; b++) begin
      hard[b] = word_hard[b] && (HDR_BIT_W'(b) < word_bits);
      conf[b] = (HDR_BIT_W'(b) < word_bits) ? word_conf[b] : '0;
    end
  end

  // syndrome over the rows of the code
  // Rows past the parity bits have no reset value and may hold anything.
  logic [ROWS-1:0] syndrome;

  always_comb begin
    for (int unsigned row = 0; row < ROWS; row++) begin
      syndrome[row] = ^(hard & h_rows[row]) && (HDR_PAR_W'(row) < parity_bits);
    end
  end

  // symbols of m bits
  logic [M_LIMIT:MMin][     Syms-1:0][M_LIMIT-1:0]             hard_split;
  logic [M_LIMIT:MMin][     Syms-1:0][M_LIMIT-1:0][CONF_W-1:0] conf_split;
  logic [    Syms-1:0][  M_LIMIT-1:0]                          sym_hard;
  logic [    Syms-1:0][  M_LIMIT-1:0][ CONF_W-1:0]             sym_conf;
  logic [    Syms-1:0][HDR_SUM_W-1:0]                          sym_sum;

  for (genvar mm = MMin; mm <= M_LIMIT; mm++) begin : g_split
    for (genvar t = 0; t < Syms; t++) begin : g_sym
      for (genvar q = 0; q < M_LIMIT; q++) begin : g_bit
        if ((q < mm) && (t * mm + q < Bits)) begin : g_in
          assign hard_split[mm][t][q] = hard[t*mm+q];
          assign conf_split[mm][t][q] = conf[t*mm+q];
        end else begin : g_out
          assign hard_split[mm][t][q] = 1'b0;
          assign conf_split[mm][t][q] = '0;
        end
      end
    end
  end

  always_comb begin
    sym_hard = '0;
    sym_conf = '0;
    for (int unsigned mm = MMin; mm <= M_LIMIT; mm++) begin
      if (m == HDR_M_W'(mm)) begin
        sym_hard = hard_split[mm];
        sym_conf = conf_split[mm];
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < Syms; t++) begin
      sym_sum[t] = '0;
      for (int unsigned q = 0; q < M_LIMIT; q++) begin
        sym_sum[t] = sym_sum[t] + HDR_SUM_W'(sym_conf[t][q]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      codeword_q <= syndrome == '0;
      sym_hard_q <= sym_hard;
      sym_conf_q <= sym_conf;
      sym_sum_q  <= sym_sum;
    end
  end

endmodule
