module crs_syndrome_chk
  import crs_pkg::*;
#(
    parameter int unsigned BEAT_SYMS = 48
) (
    input logic             clk,
    // disable iff samples the asynchronous reset by design
    /* verilator lint_off SYNCASYNCNET */
    input logic             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic             in_valid,
    input logic             in_sop,
    input logic [IDX_W-1:0] in_sop_idx,
    input logic             in_eop,
    input logic [IDX_W-1:0] in_eop_idx,
    input logic             in_abort,
    input logic             out_valid_q,
    input logic             cw_open_s1
);

  // The first evaluation in Verilator can show a clock edge at time zero on the random initial
  // values, before the testbench drives any pin, so checks start after a reset seen later.
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    if (!rst_n && ($realtime > 0)) reset_seen <= 1'b1;
  end

  logic short_cw;
  logic close_old;
  logic end_beat;

  assign short_cw  = in_sop && in_eop && (in_eop_idx >= in_sop_idx);
  assign close_old = in_valid && in_eop && !short_cw;
  assign end_beat  = in_valid && in_eop;

  // marks
  a_marks_need_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (in_sop || in_eop) |-> in_valid);

  a_sop_idx_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_valid && in_sop |-> in_sop_idx < IDX_W'(BEAT_SYMS));

  a_eop_idx_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_valid && in_eop |-> in_eop_idx < IDX_W'(BEAT_SYMS));

  // open and close
  a_eop_needs_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      close_old |-> cw_open_s1 && !in_abort);

  a_sop_needs_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_valid && in_sop && cw_open_s1 |-> in_abort || (in_eop && (in_eop_idx < in_sop_idx)));

  // latency
  a_result_after_eop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      end_beat |-> ##SYN_LATENCY out_valid_q);

  a_result_has_eop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid_q |-> $past(
      end_beat, SYN_LATENCY
  ));

endmodule

bind crs_syndrome crs_syndrome_chk #(
    .BEAT_SYMS(BEAT_SYMS)
) u_crs_syndrome_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_sop     (in_sop),
    .in_sop_idx (in_sop_idx),
    .in_eop     (in_eop),
    .in_eop_idx (in_eop_idx),
    .in_abort   (in_abort),
    .out_valid_q(out_valid_q),
    .cw_open_s1 (cw_open_s1)
);
