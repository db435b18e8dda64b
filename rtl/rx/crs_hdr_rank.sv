module crs_hdr_rank
  import crs_pkg::*;
#(
    parameter  int unsigned CONTEXTS = HDR_SEQ_MAX,
    parameter  int unsigned M_LIMIT  = HDR_M_MAX,
    localparam int unsigned Syms     = (1 << M_LIMIT) - 1
) (
    input logic clk,
    input logic rst_n,

    input logic                                         start,
    input logic          [     Syms-1:0][HDR_SUM_W-1:0] sym_sum,
    input logic          [  HDR_N_W-1:0]                n,
    input logic          [  HDR_N_W-1:0]                k,
    input logic          [  HDR_M_W-1:0]                m,
    input crs_hdr_mode_e                                mode,
    input logic          [HDR_SEQ_W-1:0]                seqs,

    output logic                               done_q,
    output logic [CONTEXTS-1:0][  HDR_M_W-1:0] rank_square_q,
    output logic [CONTEXTS-1:0][  HDR_N_W-1:0] rank_shift_q,
    output logic [CONTEXTS-1:0][HDR_IBC_W-1:0] rank_ibc_q
);

  localparam int unsigned Lanes = M_LIMIT;

  typedef enum logic [1:0] {
    RANK_IDLE,
    RANK_ISSUE,
    RANK_DRAIN,
    RANK_MERGE
  } rank_state_e;

  rank_state_e                                state_q;
  logic        [  HDR_N_W-1:0]                shift_q;
  logic        [  HDR_N_W-1:0]                last_shift;
  logic        [HDR_SEQ_W-1:0]                taken_q;
  logic        [    Lanes-1:0]                lane_on;
  logic        [    Lanes-1:0]                lane_busy;
  logic        [    Lanes-1:0]                head_valid;
  logic        [    Lanes-1:0]                pop;
  logic        [    Lanes-1:0][HDR_IBC_W-1:0] head_ibc;
  logic        [    Lanes-1:0][  HDR_N_W-1:0] head_shift;
  logic                                       issue;

  assign last_shift = (mode == HDR_MODE_SQUARING) ? '0 : n - 1'b1;
  assign issue = state_q == RANK_ISSUE;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lane_on[lane] = (mode == HDR_MODE_CYCLIC) ? (lane == 0) : (HDR_M_W'(lane) < m);
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    crs_hdr_rank_lane #(
        .LANE   (lane),
        .ENTRIES(CONTEXTS),
        .M_LIMIT(M_LIMIT)
    ) u_lane (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (start),
        .sym_sum    (sym_sum),
        .n          (n),
        .k          (k),
        .m          (m),
        .issue_valid(issue && lane_on[lane]),
        .issue_shift(shift_q),
        .pop        (pop[lane]),
        .head_valid (head_valid[lane]),
        .head_ibc   (head_ibc[lane]),
        .head_shift (head_shift[lane]),
        .busy       (lane_busy[lane])
    );
  end

  // best head, the lower lane on equal confidence
  logic                 pick_valid;
  logic [  HDR_M_W-1:0] pick_lane;
  logic [HDR_IBC_W-1:0] pick_ibc;
  logic [  HDR_N_W-1:0] pick_shift;
  logic                 merging;

  always_comb begin
    pick_valid = 1'b0;
    pick_lane  = '0;
    pick_ibc   = '0;
    pick_shift = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (head_valid[lane] && (!pick_valid || (head_ibc[lane] > pick_ibc))) begin
        pick_valid = 1'b1;
        pick_lane  = HDR_M_W'(lane);
        pick_ibc   = head_ibc[lane];
        pick_shift = head_shift[lane];
      end
    end
  end

  assign merging = (state_q == RANK_MERGE) && (taken_q != seqs);

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      pop[lane] = merging && pick_valid && (pick_lane == HDR_M_W'(lane));
    end
  end

  // sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RANK_IDLE;
      shift_q <= '0;
      taken_q <= '0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start) begin
        state_q <= RANK_ISSUE;
        shift_q <= '0;
        taken_q <= '0;
      end else begin
        case (state_q)
          RANK_IDLE: begin
          end
          RANK_ISSUE: begin
            if (shift_q == last_shift) begin
              state_q <= RANK_DRAIN;
            end else begin
              shift_q <= shift_q + 1'b1;
            end
          end
          RANK_DRAIN: begin
            if (lane_busy == '0) begin
              state_q <= RANK_MERGE;
            end
          end
          RANK_MERGE: begin
            if (merging) begin
              taken_q <= taken_q + 1'b1;
            end else begin
              state_q <= RANK_IDLE;
              done_q  <= 1'b1;
            end
          end
          default: state_q <= RANK_IDLE;
        endcase
      end
    end
  end

  // sequences past the contexts are merged for their timing and not kept
  always_ff @(posedge clk) begin
    for (int unsigned seq = 0; seq < CONTEXTS; seq++) begin
      if (merging && (taken_q == HDR_SEQ_W'(seq))) begin
        rank_square_q[seq] <= pick_lane;
        rank_shift_q[seq]  <= pick_shift;
        rank_ibc_q[seq]    <= pick_ibc;
      end
    end
  end

endmodule
