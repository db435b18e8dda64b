module crs_delay_buffer_chk
  import crs_pkg::*;
#(
    parameter  int unsigned GF_M      = 10,
    parameter  int unsigned BEAT_SYMS = 48,
    parameter  int unsigned LATENCY   = DELAY_BUF_LATENCY,
    localparam int unsigned SymsW     = BEAT_SYMS * GF_M
) (
    input logic                      clk,
    input logic                      rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // only the row number is checked
    input crs_marks_t                front_delay_marks_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic          [SymsW-1:0] front_delay_hard_q,
    input crs_row_side_t             in_side,
    input logic                      delay_out_valid_q,
    input logic          [ROW_W-1:0] delay_out_row_q,
    input crs_row_side_t             delay_out_side_q,
    input logic          [SymsW-1:0] delay_out_hard_q
);

  // The first evaluation in Verilator can show a clock edge at time zero on the random initial
  // values, before the testbench drives any pin, so checks start after a reset seen later.
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    if (!rst_n && ($realtime > 0)) reset_seen <= 1'b1;
  end

  localparam int unsigned HistDepth = 2048;
  localparam int unsigned HistW = $clog2(HistDepth);

  // input history by cycle
  logic          [ROW_W-1:0] hist_row     [HistDepth];
  crs_row_side_t             hist_side    [HistDepth];
  logic          [HistW-1:0] hist_ptr_q;
  logic          [HistW-1:0] hist_out_ptr;
  logic          [     11:0] seen_q;
  logic                      live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_ptr_q <= '0;
      seen_q     <= '0;
      live_q     <= 1'b0;
    end else begin
      hist_ptr_q <= hist_ptr_q + 1'b1;
      live_q     <= 1'b1;
      if (seen_q != 12'hFFF) begin
        seen_q <= seen_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    hist_row[hist_ptr_q]  <= front_delay_marks_q.row;
    hist_side[hist_ptr_q] <= in_side;
  end

  assign hist_out_ptr = hist_ptr_q - HistW'(LATENCY);

  // symbols by row number
  // A row number comes back after 1,024 rows, which is later than any row leaves.
  logic [SymsW-1:0] row_hard[1 << ROW_W];

  always_ff @(posedge clk) begin
    row_hard[front_delay_marks_q.row] <= front_delay_hard_q;
  end

  // row numbers count cycles
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      live_q |-> front_delay_marks_q.row == $past(
      front_delay_marks_q.row
  ) + 1'b1)
  else $error("front row number did not advance by one");

  // rows exist only once written after reset
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      delay_out_valid_q == (seen_q >= 12'(LATENCY)))
  else $error("delay_out_valid_q does not match the rows written since reset");

  // exact latency
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      delay_out_valid_q |-> delay_out_row_q == hist_row[hist_out_ptr])
  else $error("delay row %0d leaves, expected %0d", delay_out_row_q, hist_row[hist_out_ptr]);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      delay_out_valid_q |-> delay_out_side_q == hist_side[hist_out_ptr])
  else $error("delay sideband differs from the row written %0d cycles earlier", LATENCY - 1);

  a_row_symbols :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      delay_out_valid_q |-> delay_out_hard_q == row_hard[delay_out_row_q])
  else $error("row %0d leaves with symbols other than those it entered with", delay_out_row_q);

  // one row a cycle, so none is lost or repeated
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) delay_out_valid_q && $past(
      delay_out_valid_q
  ) |-> delay_out_row_q == $past(
      delay_out_row_q
  ) + 1'b1)
  else $error("delay row %0d follows row %0d", delay_out_row_q, $past(delay_out_row_q));

  // no stale sideband
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !delay_out_valid_q |-> delay_out_side_q == '0)
  else $error("sideband of a row that does not exist is not zero");

endmodule

bind crs_delay_buffer crs_delay_buffer_chk #(
    .GF_M     (GF_M),
    .BEAT_SYMS(BEAT_SYMS),
    .LATENCY  (LATENCY)
) u_crs_delay_buffer_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .front_delay_marks_q(front_delay_marks_q),
    .front_delay_hard_q (front_delay_hard_q),
    .in_side            (in_side),
    .delay_out_valid_q  (delay_out_valid_q),
    .delay_out_row_q    (delay_out_row_q),
    .delay_out_side_q   (delay_out_side_q),
    .delay_out_hard_q   (delay_out_hard_q)
);
