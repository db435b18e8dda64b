module crs_hdr_perm
  import crs_pkg::*;
#(
    parameter  int unsigned CONTEXTS = HDR_SEQ_MAX,
    parameter  int unsigned M_LIMIT  = HDR_M_MAX,
    localparam int unsigned Syms     = (1 << M_LIMIT) - 1
) (
    input logic clk,
    input logic rst_n,

    input logic                                         start,
    input logic [    Syms-1:0][M_LIMIT-1:0]             sym_hard,
    input logic [    Syms-1:0][M_LIMIT-1:0][CONF_W-1:0] sym_conf,
    input logic [ HDR_N_W-1:0]                          n,
    input logic [ HDR_N_W-1:0]                          k,
    input logic [ HDR_M_W-1:0]                          m,
    input logic [CONTEXTS-1:0][HDR_M_W-1:0]             rank_square,
    input logic [CONTEXTS-1:0][HDR_N_W-1:0]             rank_shift,

    output logic                                           load_valid_q,
    output logic                                           load_parity_q,
    output logic [CONTEXTS-1:0][HDR_M_MAX-1:0]             load_hard_q,
    output logic [CONTEXTS-1:0][HDR_M_MAX-1:0][CONF_W-1:0] load_conf_q,
    output logic                                           done_q
);

  localparam int unsigned Seqs = CONTEXTS;

  // stage 0: degree of the next permuted symbol, counted up from zero
  logic                            count_valid_q;
  logic [HDR_N_W-1:0]              count_q;
  logic [   Seqs-1:0][HDR_N_W-1:0] offset_q;
  logic                            count_last;
  logic [   Seqs-1:0][HDR_N_W-1:0] offset_next;

  assign count_last = count_q == n - 1'b1;

  always_comb begin
    for (int unsigned seq = 0; seq < Seqs; seq++) begin
      if (start) begin
        offset_next[seq] = (rank_shift[seq] == '0) ? '0 : n - rank_shift[seq];
      end else begin
        offset_next[seq] = (offset_q[seq] == n - 1'b1) ? '0 : offset_q[seq] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_q <= 1'b0;
      count_q       <= '0;
    end else if (start) begin
      count_valid_q <= 1'b1;
      count_q       <= '0;
    end else if (count_valid_q) begin
      count_valid_q <= !count_last;
      count_q       <= count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start || count_valid_q) begin
      offset_q <= offset_next;
    end
  end

  // stage 1: received symbol that lands there
  // Symbol degree d takes the symbol of degree 2^-j (d - i), and 2^-j is a rotation by m - j.
  logic                         valid_s1;
  logic                         parity_s1;
  logic [Seqs-1:0][M_LIMIT-1:0] source_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      parity_s1 <= 1'b0;
    end else begin
      valid_s1  <= count_valid_q;
      parity_s1 <= count_valid_q && (count_q < n - k);
    end
  end

  always_ff @(posedge clk) begin
    if (count_valid_q) begin
      for (int unsigned seq = 0; seq < Seqs; seq++) begin
        source_s1[seq] <=
            M_LIMIT'(n - 1'b1 - hdr_rotate(offset_q[seq], hdr_unrotate(rank_square[seq], m), m));
      end
    end
  end

  // stage 2: gather and rotate the coordinates by j
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q  <= 1'b0;
      load_parity_q <= 1'b0;
      done_q        <= 1'b0;
    end else begin
      load_valid_q  <= valid_s1;
      load_parity_q <= parity_s1;
      done_q        <= load_valid_q && !valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      for (int unsigned seq = 0; seq < Seqs; seq++) begin
        logic [HDR_M_MAX-1:0]             hard;
        logic [HDR_M_MAX-1:0][CONF_W-1:0] conf;
        logic [HDR_M_MAX-1:0]             conf_low;
        logic [HDR_M_MAX-1:0]             conf_high;
        hard = HDR_M_MAX'(sym_hard[source_s1[seq]]);
        conf = (HDR_M_MAX * CONF_W)'(sym_conf[source_s1[seq]]);
        for (int unsigned q = 0; q < HDR_M_MAX; q++) begin
          conf_low[q]  = conf[q][0];
          conf_high[q] = conf[q][1];
        end
        hard      = hdr_rotate(hard, rank_square[seq], m);
        conf_low  = hdr_rotate(conf_low, rank_square[seq], m);
        conf_high = hdr_rotate(conf_high, rank_square[seq], m);
        load_hard_q[seq] <= HDR_M_MAX'(hard[M_LIMIT-1:0]);
        for (int unsigned q = 0; q < HDR_M_MAX; q++) begin
          load_conf_q[seq][q] <= (q < M_LIMIT) ? {conf_high[q], conf_low[q]} : '0;
        end
      end
    end
  end

endmodule
