module crs_chien_start
  import crs_pkg::*;
  import crs_gf_pkg::*;
#(
    parameter int unsigned GF_M      = 10,
    parameter int unsigned BEAT_SYMS = 48,
    parameter int unsigned GF_POLY   = 32'h409,
    parameter int unsigned T_LIMIT   = T_MAX,
    // rows from a mark to its replay
    parameter int unsigned LATENCY   = HARD_LATENCY
) (
    input logic clk,
    input logic rst_n,

    input logic                                    in_valid,
    input logic          [      T_MAX:0][GF_M-1:0] in_lambda,
    input logic          [      T_W-1:0]           in_len,
    // erasures in use, zero when there are none
    input logic          [ERS_CNT_W-1:0]           in_rho,
    input crs_hard_ctx_t                           in_ctx,
    input logic          [    IDX_W-1:0]           in_sop_idx,

    input  logic                                             in_pop,
    output logic                                             out_valid_q,
    output logic          [ILV_MAX-1:0][T_LIMIT:0][GF_M-1:0] out_lambda_q,
    output crs_hard_ctx_t [ILV_MAX-1:0]                      out_ctx_q,
    output logic          [ILV_MAX-1:0][  T_W-1:0]           out_deg_q,
    output logic          [ILV_MAX-1:0]                      out_prefail_q
);

  localparam int unsigned Depth = LATENCY / CW_MIN_CYCLES + 2;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned ExpW = N_W + 1;
  localparam int unsigned ExpLowW = 5;
  localparam int unsigned ExpHighW = ExpW - ExpLowW;
  localparam int unsigned Pow2Count = $clog2(T_LIMIT) + 1;
  localparam int unsigned BoundW = T_W + 2;

  localparam int unsigned IlvValues = 3;

  typedef logic [GF_M-1:0] sym_t;
  typedef sym_t [GF_M-1:0] columns_t;
  typedef logic [ILV_MAX-1:0][ExpW-1:0] phase_offsets_t;
  typedef sym_t [(1<<ExpLowW)-1:0] low_table_t;
  typedef sym_t [(1<<ExpHighW)-1:0] high_table_t;

  typedef struct packed {
    logic [T_LIMIT:0][GF_M-1:0] lambda;
    crs_hard_ctx_t              ctx;
    logic [T_W-1:0]             deg;
    logic                       prefail;
  } entry_t;

  function automatic columns_t frobenius_columns(input int unsigned power);
    columns_t columns;
    for (int unsigned bit_idx = 0; bit_idx < GF_M; bit_idx++) begin
      columns[bit_idx] = GF_M'(gf_alpha_pow(longint'(bit_idx) << power, GF_M, GF_POLY));
    end
    return columns;
  endfunction

  function automatic columns_t [Pow2Count-1:0] build_pow2_columns();
    columns_t [Pow2Count-1:0] columns;
    for (int unsigned shift = 0; shift < Pow2Count; shift++) begin
      columns[shift] = frobenius_columns(shift);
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

  function automatic sym_t mul(input sym_t a, input sym_t b);
    return GF_M'(gf_mul(a, b, GF_M, GF_POLY));
  endfunction

  // bit positions of a power, -1 when absent
  function automatic int first_bit(input int unsigned power);
    for (int bit_idx = 0; bit_idx < 32; bit_idx++) begin
      if (power[bit_idx]) return bit_idx;
    end
    return -1;
  endfunction

  function automatic int second_bit(input int unsigned power);
    return first_bit(power & (power - 1));
  endfunction

  function automatic int unsigned rest_bits(input int unsigned power);
    int unsigned low_two;
    low_two = power & (power - 1);
    low_two = low_two & (low_two - 1);
    return low_two;
  endfunction

  // alpha^(-scale * index)
  function automatic low_table_t build_low_table(input longint scale);
    low_table_t table_value;
    for (int unsigned index = 0; index < (1 << ExpLowW); index++) begin
      table_value[index] = GF_M'(gf_alpha_pow(-scale * longint'(index), GF_M, GF_POLY));
    end
    return table_value;
  endfunction

  function automatic high_table_t build_high_table(input longint scale);
    high_table_t table_value;
    for (int unsigned index = 0; index < (1 << ExpHighW); index++) begin
      table_value[index] =
          GF_M'(gf_alpha_pow(-scale * longint'(index) * (1 << ExpLowW), GF_M, GF_POLY));
    end
    return table_value;
  endfunction

  // positions of phase p start p * W / I into the row
  function automatic phase_offsets_t [IlvValues-1:0] build_phase_offsets();
    phase_offsets_t [IlvValues-1:0] offsets;
    for (int unsigned ilv = 0; ilv < IlvValues; ilv++) begin
      for (int unsigned phase = 0; phase < ILV_MAX; phase++) begin
        offsets[ilv][phase] = ExpW'(phase * (BEAT_SYMS >> ilv));
      end
    end
    return offsets;
  endfunction

  localparam phase_offsets_t [IlvValues-1:0] PhaseOffsets = build_phase_offsets();
  localparam low_table_t BetaLow = build_low_table(1);
  localparam high_table_t BetaHigh = build_high_table(1);
  localparam columns_t [Pow2Count-1:0] Pow2Columns = build_pow2_columns();

  // stage valids
  logic                   valid_s1;
  logic                   valid_s2;
  logic                   valid_s3;
  logic                   valid_s4;
  logic                   valid_s5;
  logic                   valid_s6;

  // the result is held through the computation, as results come CW_MIN_CYCLES apart
  entry_t                 entry_s1;
  logic   [    IDX_W-1:0] sop_idx_s1;

  logic   [     ExpW-1:0] exponent_s1;
  sym_t                   beta_low_s2;
  sym_t                   beta_high_s2;
  sym_t                   beta_s3;
  sym_t   [Pow2Count-1:0] pow2_s4;
  sym_t   [    T_LIMIT:1] pow_s5;
  sym_t   [    T_LIMIT:1] pow_s6;
  entry_t                 start_entry;

  logic   [      T_W-1:0] in_deg;
  logic                   in_lambda_zero;
  logic                   in_over_bound;
  logic                   in_over_limit;

  // degree of lambda
  always_comb begin
    in_deg = '0;
    in_lambda_zero = 1'b1;
    for (int unsigned term = 0; term <= T_MAX; term++) begin
      if (in_lambda[term] != '0) begin
        in_deg = T_W'(term);
        in_lambda_zero = 1'b0;
      end
    end
  end

  // the errors and erasures together fit the checks, 2 deg + rho <= 2t
  assign in_over_bound = (BoundW'(in_deg) * 2 + BoundW'(in_rho)) > BoundW'(in_ctx.prof.t) * 2;

  // a build with fewer terms fails every codeword whose errata need more
  if (T_LIMIT < T_MAX) begin : g_limit
    assign in_over_limit = (in_deg > T_W'(T_LIMIT)) ||
        ((T_W + 1)'(in_deg) + (T_W + 1)'(in_rho) > (T_W + 1)'(2 * T_LIMIT));
  end else begin : g_no_limit
    assign in_over_limit = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
    end
  end

  // capture and failure screen
  always_ff @(posedge clk) begin
    if (in_valid) begin
      entry_s1.lambda <= in_lambda[T_LIMIT:0];
      entry_s1.ctx <= in_ctx;
      entry_s1.deg <= in_deg;
      entry_s1.prefail <= in_lambda_zero || (in_deg != in_len) || in_over_bound || in_over_limit;
      sop_idx_s1 <= in_sop_idx;
    end
  end

  // Position p * W / I of the start row holds symbol -(s / I) - [p < r] of the codeword on
  // phase p = (c + r) mod I, with r = s mod I, so its X^-1 is alpha^(1 - n - that lead).
  logic [ ILV_W-1:0] ilv_s1;
  logic [SLOT_W-1:0] start_phase_s1;
  logic [SLOT_W-1:0] phase_s1;
  logic [  ExpW-1:0] lead_s1;

  assign ilv_s1 = entry_s1.ctx.prof.ilv;
  assign start_phase_s1 = sop_idx_s1[SLOT_W-1:0] & SLOT_W'(ilv_depth(ilv_s1) - 1'b1);
  assign phase_s1 = (entry_s1.ctx.slot + start_phase_s1) & SLOT_W'(ilv_depth(ilv_s1) - 1'b1);

  always_comb begin
    unique case (ilv_s1)
      2'd0: lead_s1 = ExpW'(sop_idx_s1);
      2'd1: lead_s1 = ExpW'(sop_idx_s1 >> 1) + PhaseOffsets[1][phase_s1];
      default: lead_s1 = ExpW'(sop_idx_s1 >> 2) + PhaseOffsets[2][phase_s1];
    endcase
    if (phase_s1 < start_phase_s1) begin
      lead_s1 = lead_s1 + ExpW'(1);
    end
  end

  assign exponent_s1 = ExpW'(entry_s1.ctx.prof.n) + lead_s1 - ExpW'(1);

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      beta_low_s2  <= BetaLow[exponent_s1[ExpLowW-1:0]];
      beta_high_s2 <= BetaHigh[exponent_s1[ExpW-1:ExpLowW]];
    end
  end

  // beta
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      beta_s3 <= mul(beta_low_s2, beta_high_s2);
    end
  end

  // powers of two of beta
  always_ff @(posedge clk) begin
    if (valid_s3) begin
      for (int unsigned shift = 0; shift < Pow2Count; shift++) begin
        pow2_s4[shift] <= apply_columns(beta_s3, Pow2Columns[shift]);
      end
    end
  end

  // beta^k from the two lowest powers of two of k, then from the rest of k
  always_ff @(posedge clk) begin
    if (valid_s4) begin
      for (int unsigned power = 1; power <= T_LIMIT; power++) begin
        if (second_bit(power) < 0) begin
          pow_s5[power] <= pow2_s4[first_bit(power)];
        end else begin
          pow_s5[power] <= mul(pow2_s4[first_bit(power)], pow2_s4[second_bit(power)]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      for (int unsigned power = 1; power <= T_LIMIT; power++) begin
        if (rest_bits(power) == 0) begin
          pow_s6[power] <= pow_s5[power];
        end else begin
          pow_s6[power] <= mul(pow_s5[power], pow_s5[rest_bits(power)]);
        end
      end
    end
  end

  // starting values lambda_k beta^k
  always_comb begin
    start_entry = entry_s1;
    for (int unsigned term = 1; term <= T_LIMIT; term++) begin
      start_entry.lambda[term] = mul(entry_s1.lambda[term], pow_s6[term]);
    end
  end

  // waiting results
  entry_t [Depth-1:0] fifo_entry_q;
  logic [PtrW-1:0] fifo_wr_ptr_q;
  logic [PtrW-1:0] fifo_rd_ptr_q;
  logic [CountW-1:0] fifo_count_q;
  logic fifo_push;
  logic fifo_pop;
  entry_t fifo_head;

  // head block, filled in slot order until it holds all I codewords
  localparam int unsigned HeadCountW = $clog2(ILV_MAX + 1);

  entry_t [ILV_MAX-1:0] head_entry_q;
  logic [HeadCountW-1:0] head_count_q;
  logic [HeadCountW-1:0] head_fill;
  logic head_full;

  assign fifo_head = fifo_entry_q[fifo_rd_ptr_q];
  assign head_full = (head_count_q != '0) && (head_count_q == HeadCountW'(ilv_depth(
      head_entry_q[0].ctx.prof.ilv
  )));
  assign fifo_push = valid_s6;
  assign fifo_pop = (fifo_count_q != '0) && (!head_full || in_pop);
  assign head_fill = in_pop ? '0 : head_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q <= '0;
      fifo_rd_ptr_q <= '0;
      fifo_count_q  <= '0;
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr_q <= (fifo_wr_ptr_q == PtrW'(Depth - 1)) ? '0 : fifo_wr_ptr_q + PtrW'(1);
      end
      if (fifo_pop) begin
        fifo_rd_ptr_q <= (fifo_rd_ptr_q == PtrW'(Depth - 1)) ? '0 : fifo_rd_ptr_q + PtrW'(1);
      end
      fifo_count_q <= fifo_count_q + CountW'(fifo_push) - CountW'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_entry_q[fifo_wr_ptr_q] <= start_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_count_q <= '0;
    end else if (fifo_pop || in_pop) begin
      head_count_q <= head_fill + HeadCountW'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
      if (fifo_pop && (head_fill == HeadCountW'(slot))) begin
        head_entry_q[slot] <= fifo_head;
      end
    end
  end

  assign out_valid_q = head_full;

  always_comb begin
    for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
      out_lambda_q[slot]  = head_entry_q[slot].lambda;
      out_ctx_q[slot]     = head_entry_q[slot].ctx;
      out_deg_q[slot]     = head_entry_q[slot].deg;
      out_prefail_q[slot] = head_entry_q[slot].prefail;
    end
  end

endmodule
