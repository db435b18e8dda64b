module crs_rx_marks_chk
  import crs_pkg::*;
#(
    parameter int unsigned BEAT_SYMS = 48
) (
    input logic                             clk,
    // disable iff samples the asynchronous reset by design
    /* verilator lint_off SYNCASYNCNET */
    input logic                             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                             in_accept,
    input crs_burst_marks_t                 in_marks,
    input logic                             out_valid_q,
    input logic             [BEAT_SYMS-1:0] out_bits_q,
    input logic                             out_open_q,
    input logic                             out_err_q
);

  // The first evaluation in Verilator can show a clock edge at time zero on the random initial
  // values, before the testbench drives any pin, so checks start after a reset seen later.
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    if (!rst_n && ($realtime > 0)) reset_seen <= 1'b1;
  end

  // the beat that the outputs belong to, and the state before it
  logic             beat_q;
  logic             beat_before_q;
  logic             open_before_q;
  crs_burst_marks_t marks_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q        <= 1'b0;
      beat_before_q <= 1'b0;
      open_before_q <= 1'b0;
    end else begin
      beat_q        <= in_accept;
      beat_before_q <= beat_q;
      open_before_q <= out_open_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_accept) marks_q <= in_marks;
  end

  // marks of the beat
  logic start_mark;
  logic end_mark;
  logic start_in;
  logic end_in;
  logic both_in;

  assign start_mark = out_valid_q && marks_q.burst_start;
  assign end_mark = out_valid_q && marks_q.burst_end;
  assign start_in = start_mark && (int'(marks_q.burst_start_idx) < BEAT_SYMS);
  assign end_in = end_mark && (int'(marks_q.burst_end_idx) < BEAT_SYMS);
  assign both_in = start_in && end_in;

  // edges of the mark bits, the state before the beat ahead of symbol 0
  int unsigned rises;
  int unsigned falls;

  always_comb begin
    logic previous;
    previous = open_before_q;
    rises = 0;
    falls = 0;
    for (int unsigned lane = 0; lane < BEAT_SYMS; lane++) begin
      if (out_bits_q[lane] && !previous) rises++;
      if (!out_bits_q[lane] && previous) falls++;
      previous = out_bits_q[lane];
    end
  end

  // outputs follow the beats
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid_q == beat_q);

  a_err_on_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_err_q |-> out_valid_q);

  a_idle_keeps_state :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !out_valid_q |-> out_open_q == open_before_q);

  // the state changes only by a mark
  a_opens_by_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !open_before_q && out_open_q |-> start_in);

  a_closes_by_end :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      open_before_q && !out_open_q |-> end_in);

  a_no_marks :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid_q && !marks_q.burst_start && !marks_q.burst_end
      |-> !out_err_q && (out_open_q == open_before_q)
      && (out_bits_q == {BEAT_SYMS{open_before_q}}));

  // at most one burst ends and one starts in a beat
  a_bit_runs :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid_q |-> (rises <= 1) && (falls <= 1));

  a_open_first_bit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid_q && open_before_q |-> out_bits_q[0]);

  a_open_last_bit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid_q && out_open_q |-> out_bits_q[BEAT_SYMS-1]);

  // marks that the rules always ignore
  a_err_index :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (start_mark && !start_in) || (end_mark && !end_in) |-> out_err_q);

  a_err_start_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      start_mark && open_before_q && !end_in |-> out_err_q);

  a_err_end_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      end_mark && !open_before_q && !start_in |-> out_err_q);

  // cover points
  cp_err_start_open :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      start_in && !end_mark && open_before_q && out_err_q);

  cp_err_end_closed :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      end_in && !start_mark && !open_before_q && out_err_q);

  cp_err_open_order :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      both_in && open_before_q && (marks_q.burst_start_idx <= marks_q.burst_end_idx) && out_err_q);

  cp_err_closed_order :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      both_in && !open_before_q && (marks_q.burst_end_idx < marks_q.burst_start_idx) && out_err_q);

  cp_end_then_start :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      both_in && open_before_q && out_open_q && !out_err_q);

  cp_start_then_end :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      both_in && !open_before_q && !out_open_q && !out_err_q);

  cp_open_across_idle :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid_q && !beat_before_q && open_before_q && out_open_q);

  // an index of W or more fits the field only below 2**IDX_W symbols a beat
  if (BEAT_SYMS < (1 << IDX_W)) begin : g_index_covers
    cp_err_start_index :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        start_mark && !start_in && out_err_q);

    cp_err_end_index :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        end_mark && !end_in && out_err_q);
  end

endmodule

bind crs_rx_marks crs_rx_marks_chk #(
    .BEAT_SYMS(BEAT_SYMS)
) u_crs_rx_marks_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_accept  (in_accept),
    .in_marks   (in_marks),
    .out_valid_q(out_valid_q),
    .out_bits_q (out_bits_q),
    .out_open_q (out_open_q),
    .out_err_q  (out_err_q)
);
