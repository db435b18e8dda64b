module crs_hdr_rank_lane
  import crs_pkg::*;
#(
    parameter  int unsigned LANE    = 0,
    parameter  int unsigned ENTRIES = HDR_SEQ_MAX,
    parameter  int unsigned M_LIMIT = HDR_M_MAX,
    localparam int unsigned Syms    = (1 << M_LIMIT) - 1
) (
    input logic clk,
    input logic rst_n,

    input logic                              clear,
    input logic [   Syms-1:0][HDR_SUM_W-1:0] sym_sum,
    input logic [HDR_N_W-1:0]                n,
    input logic [HDR_N_W-1:0]                k,
    input logic [HDR_M_W-1:0]                m,

    input logic               issue_valid,
    input logic [HDR_N_W-1:0] issue_shift,

    input  logic                 pop,
    output logic                 head_valid,
    output logic [HDR_IBC_W-1:0] head_ibc,
    output logic [  HDR_N_W-1:0] head_shift,
    output logic                 busy
);

  localparam int unsigned Groups = 8;
  localparam int unsigned GroupSyms = (Syms + Groups - 1) / Groups;
  localparam int unsigned GroupW = HDR_SUM_W + $clog2(GroupSyms);
  localparam int unsigned Entries = ENTRIES;

  typedef struct packed {
    logic [HDR_IBC_W-1:0] ibc;
    logic [HDR_N_W-1:0]   shift;
  } cand_t;

  // degrees of the widest code, in M_LIMIT bits
  logic [M_LIMIT-1:0] length;
  logic [M_LIMIT-1:0] info_start;
  logic [M_LIMIT-1:0] shift;

  assign length     = M_LIMIT'(n);
  assign info_start = M_LIMIT'(n - k);
  assign shift      = M_LIMIT'(issue_shift);

  // squared degree of every received symbol
  logic [Syms-1:0][M_LIMIT-1:0] square_q;

  always_ff @(posedge clk) begin
    if (clear) begin
      for (int unsigned t = 0; t < Syms; t++) begin
        logic [M_LIMIT-1:0] degree;
        degree = length - 1'b1 - M_LIMIT'(t);
        square_q[t] <= M_LIMIT'(hdr_rotate(HDR_M_MAX'(degree), HDR_M_W'(LANE), m));
      end
    end
  end

  // stage 1: information block of this shift
  logic [   Syms-1:0][HDR_SUM_W-1:0] masked_s1;
  logic                              valid_s1;
  logic [HDR_N_W-1:0]                shift_s1;

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      for (int unsigned t = 0; t < Syms; t++) begin
        logic [M_LIMIT:0] degree;
        degree = {1'b0, square_q[t]} + {1'b0, shift};
        if (degree >= {1'b0, length}) begin
          degree = degree - {1'b0, length};
        end
        masked_s1[t] <= ((HDR_N_W'(t) < n) && (degree[M_LIMIT-1:0] >= info_start)) ?
            sym_sum[t] : '0;
      end
      shift_s1 <= issue_shift;
    end
  end

  // stage 2: group sums
  logic [ Groups-1:0][GroupW-1:0] group_s2;
  logic                           valid_s2;
  logic [HDR_N_W-1:0]             shift_s2;

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      for (int unsigned group = 0; group < Groups; group++) begin
        logic [GroupW-1:0] sum;
        sum = '0;
        for (int unsigned slot = 0; slot < GroupSyms; slot++) begin
          if (group * GroupSyms + slot < Syms) begin
            sum = sum + GroupW'(masked_s1[group*GroupSyms+slot]);
          end
        end
        group_s2[group] <= sum;
      end
      shift_s2 <= shift_s1;
    end
  end

  // stage 3: confidence of the information block
  cand_t cand_s3;
  logic  valid_s3;

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      logic [HDR_IBC_W-1:0] sum;
      sum = '0;
      for (int unsigned group = 0; group < Groups; group++) begin
        sum = sum + HDR_IBC_W'(group_s2[group]);
      end
      cand_s3 <= '{ibc: sum, shift: shift_s2};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= issue_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  // best entries, highest confidence first
  // Shifts arrive in increasing order, so an equal confidence keeps the older entry ahead.
  cand_t [Entries-1:0] entry_q;
  cand_t [Entries-1:0] entry_down;
  logic  [Entries-1:0] entry_valid_q;
  logic  [Entries-1:0] keep;
  logic  [Entries-1:0] keep_above;

  always_comb begin
    for (int unsigned slot = 0; slot < Entries; slot++) begin
      keep[slot] = entry_valid_q[slot] && (entry_q[slot].ibc >= cand_s3.ibc);
    end
    keep_above[0] = 1'b1;
    entry_down[0] = cand_s3;
    for (int unsigned slot = 1; slot < Entries; slot++) begin
      keep_above[slot] = keep[slot-1];
      entry_down[slot] = entry_q[slot-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
    end else if (clear) begin
      entry_valid_q <= '0;
    end else if (valid_s3) begin
      entry_valid_q <= Entries'({entry_valid_q, 1'b1});
    end else if (pop) begin
      entry_valid_q <= Entries'({1'b0, entry_valid_q} >> 1);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      for (int unsigned slot = 0; slot < Entries; slot++) begin
        if (!keep[slot]) begin
          entry_q[slot] <= keep_above[slot] ? cand_s3 : entry_down[slot];
        end
      end
    end else if (pop) begin
      for (int unsigned slot = 0; slot + 1 < Entries; slot++) begin
        entry_q[slot] <= entry_q[slot+1];
      end
    end
  end

  assign head_valid = entry_valid_q[0];
  assign head_ibc   = entry_q[0].ibc;
  assign head_shift = entry_q[0].shift;
  assign busy       = valid_s1 || valid_s2 || valid_s3;

endmodule
