module crs_rx_marks
  import crs_pkg::*;
#(
    parameter int unsigned BEAT_SYMS = 48
) (
    input logic clk,
    input logic rst_n,

    input logic             in_accept,
    input crs_burst_marks_t in_marks,

    output logic                 out_valid_q,
    output logic [BEAT_SYMS-1:0] out_bits_q,
    output logic                 out_open_q,
    output logic                 out_err_q
);

  if (BEAT_SYMS < 1 || BEAT_SYMS > (1 << IDX_W)) begin : g_param_check
    $error("crs_rx_marks: BEAT_SYMS must be 1 to 2**IDX_W");
  end

  localparam logic [IDX_W:0] IdxLimit = (IDX_W + 1)'(BEAT_SYMS);

  // marks inside the beat
  logic start_in;
  logic end_in;
  logic start_above_end;

  assign start_in = in_marks.burst_start && ({1'b0, in_marks.burst_start_idx} < IdxLimit);
  assign end_in = in_marks.burst_end && ({1'b0, in_marks.burst_end_idx} < IdxLimit);
  assign start_above_end = in_marks.burst_start_idx > in_marks.burst_end_idx;

  // order rules
  logic take_start;
  logic take_end;

  always_comb begin
    if (out_open_q) begin
      take_end   = end_in;
      take_start = start_in && end_in && start_above_end;
    end else begin
      take_start = start_in;
      take_end   = start_in && end_in && !start_above_end;
    end
  end

  // lane ranges
  logic [BEAT_SYMS-1:0] from_start;
  logic [BEAT_SYMS-1:0] to_end;

  for (genvar lane = 0; lane < BEAT_SYMS; lane++) begin : g_lane
    assign from_start[lane] = IDX_W'(lane) >= in_marks.burst_start_idx;
    if (lane == 0) begin : g_first
      assign to_end[lane] = 1'b1;
    end else begin : g_next
      assign to_end[lane] = IDX_W'(lane) <= in_marks.burst_end_idx;
    end
  end

  // mark bits and state after the beat
  logic [BEAT_SYMS-1:0] keep_bits;
  logic [BEAT_SYMS-1:0] new_bits;
  logic [BEAT_SYMS-1:0] bits_d;
  logic                 open_d;
  logic                 err_d;

  assign keep_bits = take_end ? to_end : '1;
  assign new_bits = take_start ? from_start : '0;
  assign bits_d = out_open_q ? (keep_bits | new_bits) : (keep_bits & new_bits);
  assign open_d = out_open_q ? (!take_end || take_start) : (take_start && !take_end);
  assign err_d = in_accept &&
      ((in_marks.burst_start && !take_start) || (in_marks.burst_end && !take_end));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_err_q   <= 1'b0;
    end else begin
      out_valid_q <= in_accept;
      out_err_q   <= err_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_bits_q <= '0;
      out_open_q <= 1'b0;
    end else if (in_accept) begin
      out_bits_q <= bits_d;
      out_open_q <= open_d;
    end
  end

endmodule
