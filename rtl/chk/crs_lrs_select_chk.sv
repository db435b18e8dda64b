module crs_lrs_select_chk
  import crs_pkg::*;
#(
    parameter int unsigned ETA_MAX = 5,
    parameter int unsigned SLOTS   = ILV_MAX
) (
    input logic clk,
    // disable iff samples the asynchronous reset by design
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic                   lrs_chase_valid_q,
    input crs_lrs_t [ETA_MAX-1:0] lrs_chase_list_q,
    input crs_lrs_t [ETA_MAX-1:0] lrs_chase_clean_q,

    input logic                                                          emit_s0,
    input logic                                                          open_q,
    input logic [1:0][SLOTS-1:0][(1<<CONF_W)-1:0][$clog2(ETA_MAX+1)-1:0] list_count_q
);

  // The first evaluation in Verilator can show a clock edge at time zero on the random initial
  // values, before the testbench drives any pin, so checks start after a reset seen later.
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    if (!rst_n && ($realtime > 0)) reset_seen <= 1'b1;
  end

  localparam int unsigned Latency = 6;

  // fixed latency from the end row to the list of codeword 0, the others on the cycles after
  end_to_list :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      emit_s0 |-> ##Latency lrs_chase_valid_q);

  list_from_end :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lrs_chase_valid_q && !$past(
      lrs_chase_valid_q
  ) |-> $past(
      emit_s0, Latency
  ));

  only_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) emit_s0 |-> open_q);

  // lowest confidence first, earlier symbol first among equals
  for (genvar slot = 1; slot < ETA_MAX; slot++) begin : g_order
    list_order :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        lrs_chase_valid_q |-> (lrs_chase_list_q[slot-1].conf < lrs_chase_list_q[slot].conf) ||
        ((lrs_chase_list_q[slot-1].conf == lrs_chase_list_q[slot].conf) &&
         (lrs_chase_list_q[slot-1].offset < lrs_chase_list_q[slot].offset)))
    else $error("least-reliable list out of order at slot %0d", slot);

    clean_order :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        lrs_chase_valid_q && (lrs_chase_clean_q[slot] != '0) |->
        (lrs_chase_clean_q[slot-1].conf < lrs_chase_clean_q[slot].conf) ||
        ((lrs_chase_clean_q[slot-1].conf == lrs_chase_clean_q[slot].conf) &&
         (lrs_chase_clean_q[slot-1].offset < lrs_chase_clean_q[slot].offset)))
    else $error("unmarked list out of order at slot %0d", slot);
  end

  // An unmarked list can be short, its empty entries being zero. A present entry is never
  // ahead of the full list's entry at its place.
  for (genvar slot = 0; slot < ETA_MAX; slot++) begin : g_clean
    clean_not_below :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        lrs_chase_valid_q && (lrs_chase_clean_q[slot] != '0) |->
        (lrs_chase_clean_q[slot].conf > lrs_chase_list_q[slot].conf) ||
        ((lrs_chase_clean_q[slot].conf == lrs_chase_list_q[slot].conf) &&
         (lrs_chase_clean_q[slot].offset >= lrs_chase_list_q[slot].offset)));
  end

  cp_marked_in_list :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lrs_chase_valid_q && (lrs_chase_clean_q != lrs_chase_list_q));

  for (genvar kind = 0; kind < 2; kind++) begin : g_kind
    for (genvar cw = 0; cw < SLOTS; cw++) begin : g_codeword
      for (genvar level = 0; level < (1 << CONF_W); level++) begin : g_count
        count_bound :
        assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
            int'(list_count_q[kind][cw][level]) <= ETA_MAX);
      end
    end
  end

endmodule

bind crs_lrs_select crs_lrs_select_chk #(
    .ETA_MAX(ETA_MAX),
    .SLOTS  (SLOTS)
) u_crs_lrs_select_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .lrs_chase_valid_q(lrs_chase_valid_q),
    .lrs_chase_list_q (lrs_chase_list_q),
    .lrs_chase_clean_q(lrs_chase_clean_q),
    .emit_s0          (emit_s0),
    .open_q           (open_q),
    .list_count_q     (list_count_q)
);
