module crs_hdr_result
  import crs_pkg::*;
#(
    parameter int unsigned CONTEXTS = HDR_SEQ_MAX,
    parameter int unsigned ROWS     = HDR_ROWS_MAX,
    parameter int unsigned BITS     = HDR_BITS_MAX,
    parameter int unsigned M_LIMIT  = HDR_M_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic                                   go,
    input logic [ CONTEXTS-1:0]                   valid,
    input logic [ CONTEXTS-1:0]                   found,
    input logic [ CONTEXTS-1:0][HDR_METRIC_W-1:0] best,
    input logic [ CONTEXTS-1:0][        BITS-1:0] best_taken,
    input logic [ CONTEXTS-1:0][        ROWS-1:0] best_state,
    input logic [ CONTEXTS-1:0][        ROWS-1:0] parity_hard,
    input logic [ CONTEXTS-1:0][     HDR_M_W-1:0] rank_square,
    input logic [ CONTEXTS-1:0][     HDR_N_W-1:0] rank_shift,
    input logic [HDR_BIT_W-1:0]                   info_bits,
    input logic [     ROWS-1:0]                   parity_mask,
    input logic [  HDR_N_W-1:0]                   n,
    input logic [  HDR_M_W-1:0]                   m,

    output logic                 done_q,
    output logic                 fail_q,
    output logic                 lowconf_q,
    output logic [    CNT_W-1:0] corr_cnt_q,
    output logic [     BITS-1:0] mask_q,
    output logic [HDR_SEQ_W-1:0] winner_q
);

  localparam int unsigned Seqs = CONTEXTS;
  localparam int unsigned Levels = $clog2(Seqs);
  localparam int unsigned SeqIdxW = (Levels > 0) ? Levels : 1;
  localparam int unsigned Leaves = 1 << Levels;
  localparam int unsigned Syms = (1 << M_LIMIT) - 1;
  localparam int unsigned Bits = BITS;
  localparam int unsigned MMin = 2;

  typedef struct packed {
    logic                    found;
    logic [HDR_METRIC_W-1:0] best;
    logic [SeqIdxW-1:0]      seq;
  } cand_t;

  // stage 1: winner, the first valid sequence or else the best stored path
  logic                            first_valid;
  logic  [SeqIdxW-1:0]             first_seq;
  cand_t [   Levels:0][Leaves-1:0] tree;

  always_comb begin
    first_valid = 1'b0;
    first_seq   = '0;
    for (int unsigned seq = 0; seq < Seqs; seq++) begin
      if (!first_valid && valid[seq]) begin
        first_valid = 1'b1;
        first_seq   = SeqIdxW'(seq);
      end
    end
  end

  // pairwise tree, the lower sequence wins on equal metrics
  // Leaves past the last context are never found, so they never win.
  always_comb begin
    tree = '0;
    for (int unsigned seq = 0; seq < Seqs; seq++) begin
      tree[0][seq] = '{found: found[seq], best: best[seq], seq: SeqIdxW'(seq)};
    end
    for (int level = 0; level < int'(Levels); level++) begin
      for (int unsigned pair = 0; pair < (Leaves >> (level + 1)); pair++) begin
        cand_t low;
        cand_t high;
        low  = tree[level][2*pair];
        high = tree[level][2*pair+1];
        if (high.found && (!low.found || ($signed(high.best) > $signed(low.best)))) begin
          tree[level+1][pair] = high;
        end else begin
          tree[level+1][pair] = low;
        end
      end
    end
  end

  logic               valid_s1;
  logic               fail_s1;
  logic               lowconf_s1;
  logic [SeqIdxW-1:0] seq_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= go;
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      fail_s1    <= !first_valid && !tree[Levels][0].found;
      lowconf_s1 <= !first_valid && tree[Levels][0].found;
      seq_s1     <= first_valid ? first_seq : tree[Levels][0].seq;
    end
  end

  // stage 2: changed bits in permuted order, and where each received symbol went
  logic                            valid_s2;
  logic                            fail_s2;
  logic                            lowconf_s2;
  logic [SeqIdxW-1:0]              seq_s2;
  // verilator lint_off UNUSEDSIGNAL
  // the widest full-length code leaves the top bits out
  logic [   Bits-1:0]              perm_mask_s2;
  // verilator lint_on UNUSEDSIGNAL
  logic [   Syms-1:0][M_LIMIT-1:0] target_s2;
  logic [HDR_M_W-1:0]              square_s2;
  logic [   Bits-1:0]              parity_wide;
  logic [   ROWS-1:0]              parity_changed;
  logic [HDR_M_W-1:0]              square_s1;
  logic [M_LIMIT-1:0]              shift_s1;
  logic [M_LIMIT-1:0]              length;

  assign square_s1 = rank_square[seq_s1];
  assign parity_changed = (best_state[seq_s1] ^ parity_hard[seq_s1]) & parity_mask;
  assign parity_wide = Bits'(parity_changed);

  // degrees of the widest code, in M_LIMIT bits
  assign shift_s1 = M_LIMIT'(rank_shift[seq_s1]);
  assign length = M_LIMIT'(n);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      fail_s2      <= fail_s1;
      lowconf_s2   <= lowconf_s1;
      seq_s2       <= seq_s1;
      square_s2    <= square_s1;
      perm_mask_s2 <= fail_s1 ? '0 : best_taken[seq_s1] | (parity_wide << info_bits);
      for (int unsigned t = 0; t < Syms; t++) begin
        logic [M_LIMIT-1:0] squared;
        logic [  M_LIMIT:0] degree;
        squared = length - 1'b1 - M_LIMIT'(t);
        squared = M_LIMIT'(hdr_rotate(HDR_M_MAX'(squared), square_s1, m));
        degree  = {1'b0, squared} + {1'b0, shift_s1};
        if (degree >= {1'b0, length}) begin
          degree = degree - {1'b0, length};
        end
        target_s2[t] <= length - 1'b1 - degree[M_LIMIT-1:0];
      end
    end
  end

  // stage 3: back to received order
  logic [M_LIMIT:MMin][   Syms-1:0][M_LIMIT-1:0] perm_split;
  logic [    Syms-1:0][M_LIMIT-1:0]              perm_syms;

  for (genvar mm = MMin; mm <= M_LIMIT; mm++) begin : g_split
    for (genvar t = 0; t < Syms; t++) begin : g_sym
      for (genvar q = 0; q < M_LIMIT; q++) begin : g_bit
        if ((q < mm) && (t * mm + q < Bits)) begin : g_in
          assign perm_split[mm][t][q] = perm_mask_s2[t*mm+q];
        end else begin : g_out
          assign perm_split[mm][t][q] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    perm_syms = '0;
    for (int unsigned mm = MMin; mm <= M_LIMIT; mm++) begin
      if (m == HDR_M_W'(mm)) begin
        perm_syms = perm_split[mm];
      end
    end
  end

  logic                            valid_s3;
  logic                            fail_s3;
  logic                            lowconf_s3;
  logic [SeqIdxW-1:0]              seq_s3;
  logic [   Syms-1:0][M_LIMIT-1:0] recv_syms_s3;
  logic [HDR_M_W-1:0]              unsquare_s2;

  assign unsquare_s2 = hdr_unrotate(square_s2, m);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      fail_s3    <= fail_s2;
      lowconf_s3 <= lowconf_s2;
      seq_s3     <= seq_s2;
      for (int unsigned t = 0; t < Syms; t++) begin
        logic [M_LIMIT-1:0] symbol;
        symbol = M_LIMIT'(hdr_rotate(HDR_M_MAX'(perm_syms[target_s2[t]]), unsquare_s2, m));
        recv_syms_s3[t] <= (HDR_N_W'(t) < n) ? symbol : '0;
      end
    end
  end

  // stage 4: packed mask and symbol weights
  logic [M_LIMIT:MMin][Bits-1:0] recv_join;
  logic [    Bits-1:0]           recv_mask;

  for (genvar mm = MMin; mm <= M_LIMIT; mm++) begin : g_join
    for (genvar b = 0; b < Bits; b++) begin : g_bit
      if (b / mm < Syms) begin : g_in
        assign recv_join[mm][b] = recv_syms_s3[b/mm][b%mm];
      end else begin : g_out
        assign recv_join[mm][b] = 1'b0;
      end
    end
  end

  always_comb begin
    recv_mask = '0;
    for (int unsigned mm = MMin; mm <= M_LIMIT; mm++) begin
      if (m == HDR_M_W'(mm)) begin
        recv_mask = recv_join[mm];
      end
    end
  end

  localparam int unsigned WeightW = $clog2(M_LIMIT + 1);

  logic                         valid_s4;
  logic [Syms-1:0][WeightW-1:0] weight_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      mask_q <= recv_mask;
      for (int unsigned t = 0; t < Syms; t++) begin
        weight_s4[t] <= WeightW'($countones(recv_syms_s3[t]));
      end
      fail_q    <= fail_s3;
      lowconf_q <= lowconf_s3;
      winner_q  <= HDR_SEQ_W'(seq_s3);
    end
  end

  // stage 5: bits changed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      logic [CNT_W-1:0] sum;
      sum = '0;
      for (int unsigned t = 0; t < Syms; t++) begin
        sum = sum + CNT_W'(weight_s4[t]);
      end
      corr_cnt_q <= sum;
    end
  end

endmodule
