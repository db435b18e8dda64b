module crs_hdr_check
  import crs_pkg::*;
(
    input logic clk,

    input logic                                      start,
    input logic [HDR_BITS_MAX-1:0]                   word_hard,
    input logic [HDR_BITS_MAX-1:0][      CONF_W-1:0] word_conf,
    input logic [HDR_ROWS_MAX-1:0][HDR_BITS_MAX-1:0] h_rows,
    input logic [   HDR_BIT_W-1:0]                   word_bits,
    input logic [     HDR_M_W-1:0]                   m,

    output logic                                            codeword_q,
    output logic [HDR_N_MAX-1:0][HDR_M_MAX-1:0]             sym_hard_q,
    output logic [HDR_N_MAX-1:0][HDR_M_MAX-1:0][CONF_W-1:0] sym_conf_q,
    output logic [HDR_N_MAX-1:0][HDR_SUM_W-1:0]             sym_sum_q
);

  localparam int unsigned Bits = HDR_BITS_MAX;
  localparam int unsigned Syms = HDR_N_MAX;
  localparam int unsigned MMin = 2;

  // bits outside the header are dropped
  logic [Bits-1:0]             hard;
  // verilator lint_off UNUSEDSIGNAL
  // 63 symbols of 6 bits leave the top confidences out
  logic [Bits-1:0][CONF_W-1:0] conf;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int unsigned b = 0; b < Bits; b++) begin
      hard[b] = word_hard[b] && (HDR_BIT_W'(b) < word_bits);
      conf[b] = (HDR_BIT_W'(b) < word_bits) ? word_conf[b] : '0;
    end
  end

  // syndrome
  logic [HDR_ROWS_MAX-1:0] syndrome;

  always_comb begin
    for (int unsigned row = 0; row < HDR_ROWS_MAX; row++) begin
      syndrome[row] = ^(hard & h_rows[row]);
    end
  end

  // symbols of m bits
  logic [HDR_M_MAX:MMin][     Syms-1:0][HDR_M_MAX-1:0]             hard_split;
  logic [HDR_M_MAX:MMin][     Syms-1:0][HDR_M_MAX-1:0][CONF_W-1:0] conf_split;
  logic [      Syms-1:0][HDR_M_MAX-1:0]                            sym_hard;
  logic [      Syms-1:0][HDR_M_MAX-1:0][   CONF_W-1:0]             sym_conf;
  logic [      Syms-1:0][HDR_SUM_W-1:0]                            sym_sum;

  for (genvar mm = MMin; mm <= HDR_M_MAX; mm++) begin : g_split
    for (genvar t = 0; t < Syms; t++) begin : g_sym
      for (genvar q = 0; q < HDR_M_MAX; q++) begin : g_bit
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
    for (int unsigned mm = MMin; mm <= HDR_M_MAX; mm++) begin
      if (m == HDR_M_W'(mm)) begin
        sym_hard = hard_split[mm];
        sym_conf = conf_split[mm];
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < Syms; t++) begin
      sym_sum[t] = '0;
      for (int unsigned q = 0; q < HDR_M_MAX; q++) begin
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
