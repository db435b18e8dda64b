module crs_hdr_ctx
  import crs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [   HDR_BIT_W-1:0]                   info_bits,
    input logic [HDR_ROWS_MAX-1:0]                   parity_mask,
    input logic [     HDR_M_W-1:0]                   m,
    input logic [             7:0][ HDR_ENTRY_W-1:0] metric,
    input logic [    HDR_DT_W-1:0]                   delta_t,
    input logic [  HDR_BIAS_W-1:0]                   bias,
    input logic [ HDR_LIMIT_W-1:0]                   limit,
    input logic [  HDR_STEP_W-1:0]                   step_limit,
    input logic [HDR_ROWS_MAX-1:0][HDR_BITS_MAX-1:0] h_rows,

    input logic                             load_valid,
    input logic                             load_parity,
    input logic [HDR_M_MAX-1:0]             load_hard,
    input logic [HDR_M_MAX-1:0][CONF_W-1:0] load_conf,

    input  logic start,
    input  logic enable,
    input  logic run,
    output logic ext_req_d,
    input  logic ext_grant,
    input  logic stop_all,

    output logic                    done_q,
    output logic                    valid_q,
    output logic                    found_q,
    output logic [HDR_METRIC_W-1:0] best_q,
    output logic [HDR_BITS_MAX-1:0] best_taken_q,
    output logic [HDR_ROWS_MAX-1:0] best_state_q,
    output logic [HDR_ROWS_MAX-1:0] parity_hard_q,
    output logic [ HDR_LIMIT_W-1:0] ext_q,
    output logic [  HDR_STEP_W-1:0] steps_q
);

  localparam int unsigned MetricW = HDR_METRIC_W;
  localparam int unsigned Bits = HDR_BITS_MAX;
  localparam int unsigned Rows = HDR_ROWS_MAX;
  localparam int unsigned MMin = 2;

  typedef enum logic [1:0] {
    PEND_BEST   = 2'd0,
    PEND_SECOND = 2'd1,
    PEND_NONE   = 2'd2
  } pend_e;

  typedef struct packed {
    logic              hard;
    logic [CONF_W-1:0] conf;
    logic              taken;
    logic [Rows-1:0]   col;
  } tap_t;

  // permuted word, shifted in m bits at a time
  logic [      Bits-1:0]                         word_hard_q;
  logic [      Bits-1:0][CONF_W-1:0]             word_conf_q;
  logic [      Bits-1:0]                         word_hard_d;
  logic [      Bits-1:0][CONF_W-1:0]             word_conf_d;
  logic [      Rows-1:0]                         parity_hard_d;
  logic [      Rows-1:0][CONF_W-1:0]             parity_conf_q;
  logic [      Rows-1:0][CONF_W-1:0]             parity_conf_d;

  logic [HDR_M_MAX:MMin][  Bits-1:0]             word_hard_shift;
  logic [HDR_M_MAX:MMin][  Bits-1:0][CONF_W-1:0] word_conf_shift;
  logic [HDR_M_MAX:MMin][  Rows-1:0]             parity_hard_shift;
  logic [HDR_M_MAX:MMin][  Rows-1:0][CONF_W-1:0] parity_conf_shift;

  for (genvar mm = MMin; mm <= HDR_M_MAX; mm++) begin : g_shift
    assign word_hard_shift[mm]   = {word_hard_q[Bits-1-mm:0], load_hard[mm-1:0]};
    assign word_conf_shift[mm]   = {word_conf_q[Bits-1-mm:0], load_conf[mm-1:0]};
    assign parity_hard_shift[mm] = {parity_hard_q[Rows-1-mm:0], load_hard[mm-1:0]};
    assign parity_conf_shift[mm] = {parity_conf_q[Rows-1-mm:0], load_conf[mm-1:0]};
  end

  always_comb begin
    word_hard_d   = word_hard_q;
    word_conf_d   = word_conf_q;
    parity_hard_d = parity_hard_q;
    parity_conf_d = parity_conf_q;
    for (int unsigned mm = MMin; mm <= HDR_M_MAX; mm++) begin
      if (m == HDR_M_W'(mm)) begin
        word_hard_d   = word_hard_shift[mm];
        word_conf_d   = word_conf_shift[mm];
        parity_hard_d = parity_hard_shift[mm];
        parity_conf_d = parity_conf_shift[mm];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_valid) begin
      word_hard_q <= word_hard_d;
      word_conf_q <= word_conf_d;
    end
  end

  always_ff @(posedge clk) begin
    if (load_valid && load_parity) begin
      parity_hard_q <= parity_hard_d;
      parity_conf_q <= parity_conf_d;
    end
  end

  // search state
  logic        [HDR_BIT_W-1:0] depth_q;
  logic signed [  MetricW-1:0] lam_q;
  logic signed [  MetricW-1:0] thr_q;
  pend_e                       pending_q;
  logic        [     Rows-1:0] state_q;
  logic        [     Bits-1:0] taken_q;
  tap_t                        cur_q;
  tap_t                        prev_q;

  // read port, one per context
  logic        [HDR_BIT_W-1:0] read_addr;
  logic                        read_in_range;
  tap_t                        read_tap;

  assign read_in_range = read_addr < HDR_BIT_W'(Bits);

  always_comb begin
    read_tap = '0;
    if (read_in_range) begin
      read_tap.hard  = word_hard_q[read_addr];
      read_tap.conf  = word_conf_q[read_addr];
      read_tap.taken = taken_q[read_addr];
      for (int unsigned row = 0; row < Rows; row++) begin
        read_tap.col[row] = h_rows[row][read_addr];
      end
    end
  end

  // branch metrics and action
  logic                      active;
  logic                      at_leaf;
  logic signed [MetricW-1:0] delta;
  logic signed [MetricW-1:0] delta_mask;
  logic signed [MetricW-1:0] mu_fwd;
  logic signed [MetricW-1:0] mu_back;
  logic signed [MetricW-1:0] fwd_metric;
  logic signed [MetricW-1:0] back_metric;
  logic signed [MetricW-1:0] thr_band;
  logic                      update;
  logic                      fwd_want;
  logic                      own_refuse;
  logic                      fwd;
  logic                      refuse;
  logic                      back;
  logic                      thr_change;
  logic                      step;
  logic                      branch;

  assign active = run && !done_q;
  assign at_leaf = depth_q == info_bits;
  assign delta = MetricW'(delta_t);
  assign delta_mask = -delta;
  assign branch = pending_q == PEND_SECOND;
  assign mu_fwd = MetricW'($signed(metric[{cur_q.conf, branch}]));
  assign mu_back = MetricW'($signed(metric[{prev_q.conf, prev_q.taken}]));
  assign fwd_metric = lam_q + mu_fwd;
  assign back_metric = lam_q - mu_back;
  assign thr_band = thr_q + delta;

  assign update = at_leaf && (pending_q == PEND_BEST);
  assign fwd_want = !update && (depth_q < info_bits) && (pending_q != PEND_NONE) &&
      (fwd_metric >= thr_q);
  assign own_refuse = fwd_want && (ext_q >= limit);
  assign ext_req_d = active && fwd_want && !own_refuse;
  assign fwd = ext_req_d && ext_grant;
  assign refuse = active && fwd_want && !fwd;
  assign back = active && !update && !fwd_want && (depth_q != '0) && (back_metric >= thr_q);
  assign thr_change = active && !update && !fwd_want && !back;
  assign step = (active && update) || fwd || back || thr_change;

  // the window refill address follows the move, so this read closes the cycle
  always_comb begin
    if (start) begin
      read_addr = '0;
    end else if (back) begin
      read_addr = depth_q - HDR_BIT_W'(2);
    end else begin
      read_addr = depth_q + 1'b1;
    end
  end

  // path metric of the leaf
  logic signed [MetricW-1:0] leaf_parity;
  logic signed [MetricW-1:0] leaf_metric;
  logic                      leaf_better;
  logic                      leaf_valid;

  always_comb begin
    leaf_parity = '0;
    for (int unsigned row = 0; row < Rows; row++) begin
      if (parity_mask[row]) begin
        leaf_parity = leaf_parity +
            MetricW'($signed(metric[{parity_conf_q[row], state_q[row]^parity_hard_q[row]}]));
      end
    end
  end

  assign leaf_metric = lam_q + leaf_parity;
  assign leaf_better = !found_q || (leaf_metric > $signed(best_q));
  assign leaf_valid  = leaf_metric >= MetricW'($signed(bias));

  // moves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_q   <= '0;
      lam_q     <= '0;
      thr_q     <= '0;
      pending_q <= PEND_BEST;
      state_q   <= '0;
    end else if (start) begin
      depth_q   <= '0;
      lam_q     <= '0;
      thr_q     <= '0;
      pending_q <= PEND_BEST;
      state_q   <= '0;
    end else if (step) begin
      if (fwd) begin
        depth_q   <= depth_q + 1'b1;
        lam_q     <= fwd_metric;
        pending_q <= PEND_BEST;
        if (lam_q < thr_band) begin
          thr_q <= fwd_metric & delta_mask;
        end
        if (cur_q.hard ^ branch) begin
          state_q <= state_q ^ cur_q.col;
        end
      end else if (back) begin
        depth_q   <= depth_q - 1'b1;
        lam_q     <= back_metric;
        pending_q <= prev_q.taken ? PEND_NONE : PEND_SECOND;
        if (prev_q.hard ^ prev_q.taken) begin
          state_q <= state_q ^ prev_q.col;
        end
      end else if (thr_change) begin
        if (at_leaf) begin
          thr_q <= back_metric & delta_mask;
        end else begin
          thr_q     <= thr_q - delta;
          pending_q <= PEND_BEST;
        end
      end else begin
        pending_q <= PEND_NONE;
      end
    end
  end

  // window of depths l - 1 and l
  always_ff @(posedge clk) begin
    if (start) begin
      cur_q <= read_tap;
    end else if (fwd) begin
      prev_q       <= cur_q;
      prev_q.taken <= branch;
      cur_q        <= read_tap;
    end else if (back) begin
      cur_q  <= prev_q;
      prev_q <= read_tap;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      taken_q <= '0;
    end else if (fwd) begin
      taken_q[depth_q] <= branch;
    end
  end

  // counts and stop
  logic [HDR_STEP_W-1:0] steps_d;

  assign steps_d = steps_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_q   <= '0;
      steps_q <= '0;
    end else if (start) begin
      ext_q   <= '0;
      steps_q <= '0;
    end else begin
      if (fwd) begin
        ext_q <= ext_q + 1'b1;
      end
      if (step) begin
        steps_q <= steps_d;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q  <= 1'b1;
      valid_q <= 1'b0;
    end else if (start) begin
      done_q  <= !enable;
      valid_q <= 1'b0;
    end else if (run) begin
      if (refuse || stop_all || (step && (steps_d >= step_limit))) begin
        done_q <= 1'b1;
      end
      if (active && update && leaf_valid) begin
        done_q  <= 1'b1;
        valid_q <= 1'b1;
      end
    end
  end

  // best leaf so far
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q <= 1'b0;
      best_q  <= '0;
    end else if (start) begin
      found_q <= 1'b0;
      best_q  <= '0;
    end else if (active && update && leaf_better) begin
      found_q <= 1'b1;
      best_q  <= leaf_metric;
    end
  end

  always_ff @(posedge clk) begin
    if (active && update && leaf_better) begin
      best_taken_q <= taken_q;
      best_state_q <= state_q;
    end
  end

endmodule
