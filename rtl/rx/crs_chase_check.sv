module crs_chase_check
  import crs_pkg::*;
  import crs_gf_pkg::*;
#(
    parameter  int unsigned GF_M    = 10,
    parameter  int unsigned GF_POLY = 32'h409,
    parameter  int unsigned FCR     = 1,
    parameter  int unsigned CTXS    = 4,
    parameter  int unsigned PAR     = PAR_MAX,
    parameter  int unsigned ETA_MAX = ETA_MAX_ALL,
    localparam int unsigned CtxW    = $clog2(CTXS),
    localparam int unsigned BaseW   = N_W + 1
) (
    input logic clk,
    input logic rst_n,

    // scaled syndromes of the received word and strengths of every context
    input logic [CTXS-1:0][PAR-1:0][GF_M-1:0] in_ctx_syn,
    input logic [CTXS-1:0][T_W-1:0]           in_ctx_t,

    // changed positions of a codeword, closed by a marker
    input logic             in_valid,
    input logic             in_marker,
    input logic [ CtxW-1:0] in_slot,
    input logic             in_nocand,
    input logic [BaseW-1:0] in_pos,
    input logic             in_root,
    input logic             in_erased,
    input logic             in_flip,
    input logic [ GF_M-1:0] in_delta,
    input logic [ GF_M-1:0] in_value,
    input logic             in_zero,

    // results in codeword order, each held until it is taken
    output logic      [           1:0] out_count_q,
    output logic                       out_ready,
    output logic                       out_ok,
    output logic      [      CtxW-1:0] out_slot,
    output logic      [CORR_CNT_W-1:0] out_ncorr,
    output crs_corr_t [  CORR_MAX-1:0] out_corr,
    input  logic                       in_pop
);

  localparam int unsigned Results = 2;
  localparam int unsigned CorrLimit = (PAR + ETA_MAX < CORR_MAX) ? PAR + ETA_MAX : CORR_MAX;

  typedef logic [GF_M-1:0] sym_t;

  function automatic sym_t mul(input sym_t a, input sym_t b);
    return GF_M'(gf_mul(a, b, GF_M, GF_POLY));
  endfunction

  // net change of the position: flip and errata value add
  logic errata;
  sym_t net;
  logic bad;
  logic keep;

  assign errata = in_root || in_erased;
  assign net = (in_flip ? in_delta : '0) ^ (errata ? in_value : '0);
  assign bad = in_valid && ((in_root && (in_value == '0)) || (errata && in_zero) ||
                            (in_root && in_erased));
  assign keep = in_valid && (net != '0);

  // corrections in position order
  logic      [CORR_CNT_W-1:0] count_q;
  logic                       fail_q;
  crs_corr_t [ CorrLimit-1:0] corr_q;
  logic                       full;

  assign full = (count_q == CORR_CNT_W'(CorrLimit));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      fail_q  <= 1'b0;
    end else if (in_marker) begin
      count_q <= '0;
      fail_q  <= 1'b0;
    end else begin
      if (keep && !full) begin
        count_q <= count_q + 1'b1;
      end
      if (bad || (keep && full)) begin
        fail_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < CorrLimit; slot++) begin
      if (keep && (count_q == CORR_CNT_W'(slot))) begin
        corr_q[slot] <= '{offset: N_W'(in_pos), value: SYM_W_MAX'(net)};
      end
    end
  end

  // results wait for the check, in order
  logic      [Results-1:0]                 result_decided_q;
  logic      [Results-1:0]                 result_ok_q;
  logic      [Results-1:0]                 result_fail_q;
  logic      [Results-1:0][      CtxW-1:0] result_slot_q;
  logic      [Results-1:0][CORR_CNT_W-1:0] result_ncorr_q;
  crs_corr_t [Results-1:0][ CorrLimit-1:0] result_corr_q;
  logic                                    push_ptr_q;
  logic                                    decide_ptr_q;
  logic                                    pop_ptr_q;
  logic                                    decide;
  logic                                    verdict;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_decided_q <= '0;
      result_ok_q      <= '0;
      push_ptr_q       <= 1'b0;
      decide_ptr_q     <= 1'b0;
      pop_ptr_q        <= 1'b0;
      out_count_q      <= '0;
    end else begin
      out_count_q <= out_count_q + 2'(in_marker) - 2'(in_pop);
      if (in_marker) begin
        push_ptr_q <= !push_ptr_q;
      end
      if (decide) begin
        result_decided_q[decide_ptr_q] <= 1'b1;
        result_ok_q[decide_ptr_q]      <= verdict && !result_fail_q[decide_ptr_q];
        decide_ptr_q                   <= !decide_ptr_q;
      end
      if (in_pop) begin
        result_decided_q[pop_ptr_q] <= 1'b0;
        pop_ptr_q                   <= !pop_ptr_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_marker) begin
      result_fail_q[push_ptr_q]  <= fail_q || in_nocand;
      result_slot_q[push_ptr_q]  <= in_slot;
      result_ncorr_q[push_ptr_q] <= count_q;
      result_corr_q[push_ptr_q]  <= corr_q;
    end
  end

  assign out_ready = result_decided_q[pop_ptr_q];
  assign out_ok    = result_ok_q[pop_ptr_q];
  assign out_slot  = result_slot_q[pop_ptr_q];
  assign out_ncorr = result_ncorr_q[pop_ptr_q];

  always_comb begin
    out_corr = '0;
    out_corr[CorrLimit-1:0] = result_corr_q[pop_ptr_q];
  end

  // z^-1 and z^-FCR of the position
  logic [1:0]           valid_q;
  logic [1:0]           marker_q;
  logic [1:0][CtxW-1:0] slot_q;
  sym_t [1:0]           net_q;
  logic                 step_valid;
  sym_t                 step;
  sym_t                 first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      marker_q <= '0;
      slot_q   <= '0;
    end else begin
      valid_q  <= {valid_q[0], in_valid};
      marker_q <= {marker_q[0], in_marker};
      slot_q   <= {slot_q[0], in_slot};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      net_q[0] <= net;
    end
    if (valid_q[0]) begin
      net_q[1] <= net_q[0];
    end
  end

  crs_chase_pow #(
      .GF_M   (GF_M),
      .GF_POLY(GF_POLY),
      .SCALE  (-longint'(1))
  ) u_step (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_exp     (in_pos),
      .out_valid_q(step_valid),
      .out_pow_q  (step)
  );

  // verilator lint_off PINCONNECTEMPTY
  // both powers share one valid
  crs_chase_pow #(
      .GF_M   (GF_M),
      .GF_POLY(GF_POLY),
      .SCALE  (-longint'(FCR))
  ) u_first (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_exp     (in_pos),
      .out_valid_q(),
      .out_pow_q  (first)
  );
  // verilator lint_on PINCONNECTEMPTY

  // link i adds net z^-(FCR + i) to sum i; a marker compares each sum and clears it
  // Links from PAR on carry only the marker and the verdict, so that the check keeps its
  // latency with fewer parity symbols.
  logic [    PAR-1:0]           link_valid_q;
  logic [PAR_MAX-1:0]           link_marker_q;
  logic [    PAR-1:0][CtxW-1:0] link_slot_q;
  logic [PAR_MAX-1:0]           link_ok_q;
  sym_t [    PAR-1:0]           link_term_q;
  sym_t [    PAR-1:0]           link_step_q;
  sym_t [    PAR-1:0]           sum_q;
  logic [PAR_MAX-1:0]           match;

  always_comb begin
    match = '1;
    for (int unsigned index = 0; index < PAR; index++) begin
      match[index] = (sum_q[index] == in_ctx_syn[link_slot_q[index]][index]) ||
          (index >= 2 * int'(in_ctx_t[link_slot_q[index]]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_q  <= '0;
      link_marker_q <= '0;
      link_slot_q   <= '0;
      link_ok_q     <= '0;
    end else begin
      link_valid_q  <= {link_valid_q[PAR-2:0], valid_q[1]};
      link_marker_q <= {link_marker_q[PAR_MAX-2:0], marker_q[1]};
      link_slot_q   <= {link_slot_q[PAR-2:0], slot_q[1]};
      link_ok_q     <= {link_ok_q[PAR_MAX-2:0] & match[PAR_MAX-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid) begin
      link_term_q[0] <= mul(net_q[1], first);
      link_step_q[0] <= step;
    end
    for (int unsigned index = 1; index < PAR; index++) begin
      if (link_valid_q[index-1]) begin
        link_term_q[index] <= mul(link_term_q[index-1], link_step_q[index-1]);
        link_step_q[index] <= link_step_q[index-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q <= '0;
    end else begin
      for (int unsigned index = 0; index < PAR; index++) begin
        if (link_marker_q[index]) begin
          sum_q[index] <= '0;
        end else if (link_valid_q[index]) begin
          sum_q[index] <= sum_q[index] ^ link_term_q[index];
        end
      end
    end
  end

  assign decide  = link_marker_q[PAR_MAX-1];
  assign verdict = link_ok_q[PAR_MAX-1] && match[PAR_MAX-1];

endmodule
