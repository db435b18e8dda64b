module crs_rx_runs_chk
  import crs_pkg::*;
#(
    parameter int unsigned BEAT_SYMS = 48,
    parameter int unsigned LATENCY   = 7
) (
    input logic                         clk,
    // disable iff samples the asynchronous reset by design
    /* verilator lint_off SYNCASYNCNET */
    input logic                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    input crs_marks_t                   in_marks,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         out_valid_q,
    input logic           [  ILV_W-1:0] out_ilv_q,
    input crs_ers_count_t [ILV_MAX-1:0] out_cw_q,
    input logic                         valid_s6,
    input logic                         start_s6,
    input logic                         emit_s6,
    input logic           [ILV_MAX-1:0] tally_last_s6,
    input logic           [ILV_MAX-1:0] close_first_s6
);

  // The first evaluation in Verilator can show a clock edge at time zero on the random initial
  // values, before the testbench drives any pin, so checks start after a reset seen later.
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    if (!rst_n && ($realtime > 0)) reset_seen <= 1'b1;
  end

  typedef struct packed {
    logic [ILV_W-1:0]  ilv;
    logic [N_W-1:0]    n;
    logic [QIDX_W-1:0] entry;
  } block_t;

  // payload blocks as the framing marks give them
  logic   start;
  logic   close;
  logic   block_open;
  block_t ending;

  assign start  = in_marks.valid && in_marks.sop && (in_marks.sop_kind == KIND_PAYLOAD);
  assign close  = in_marks.valid && in_marks.eop && (in_marks.eop_kind == KIND_PAYLOAD);
  assign ending = '{ilv: in_marks.eop_prof.ilv, n: in_marks.eop_prof.n, entry: in_marks.eop_entry};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_open <= 1'b0;
    end else if (start || close || (in_marks.abort && (in_marks.abort_kind == KIND_PAYLOAD))) begin
      block_open <= start;
    end
  end

  // beats that continue an open block, and blocks that close, as each stage sees them
  logic   [LATENCY-1:0] emit_line;
  logic   [LATENCY-1:0] cont_line;
  block_t               block_line[LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_line <= '0;
      cont_line <= '0;
    end else begin
      emit_line <= {emit_line[LATENCY-2:0], close && block_open};
      cont_line <= {cont_line[LATENCY-2:0], in_marks.valid && block_open && !start};
    end
  end

  always_ff @(posedge clk) begin
    block_line[0] <= ending;
    for (int unsigned index = 1; index < LATENCY; index++) begin
      block_line[index] <= block_line[index-1];
    end
  end

  // each set against the block it closes
  block_t result_block;
  logic   sets_valid;
  logic   sets_ordered;
  logic   sets_inside;
  logic   sets_counted;
  logic   five_runs;
  logic   rho_full;

  assign result_block = block_line[LATENCY-1];

  always_comb begin
    int unsigned run_sum;
    int unsigned runs_given;
    int unsigned runs_expected;
    int unsigned run_end;
    run_sum       = 0;
    runs_given    = 0;
    runs_expected = 0;
    run_end       = 0;
    sets_valid    = 1'b1;
    sets_ordered  = 1'b1;
    sets_inside   = 1'b1;
    sets_counted  = 1'b1;
    five_runs     = 1'b0;
    rho_full      = 1'b0;
    for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
      if (slot >= int'(ilv_depth(out_ilv_q))) begin
        if (out_cw_q[slot] != '0) sets_valid = 1'b0;
      end else begin
        if (out_cw_q[slot].entry != result_block.entry + QIDX_W'(slot)) sets_valid = 1'b0;
        if (int'(out_cw_q[slot].ers.rho) > ERS_RHO_SAT) sets_valid = 1'b0;
        if (int'(out_cw_q[slot].run_cnt) > ERS_RUNS + 1) sets_valid = 1'b0;
        if ((out_cw_q[slot].ers.rho == '0) != (out_cw_q[slot].run_cnt == '0)) sets_valid = 1'b0;
        if (int'(out_cw_q[slot].run_cnt) == ERS_RUNS + 1) five_runs = 1'b1;
        if (int'(out_cw_q[slot].ers.rho) == PAR_MAX) rho_full = 1'b1;
        run_sum = 0;
        runs_given = 0;
        run_end = 0;
        runs_expected = (int'(out_cw_q[slot].run_cnt) > ERS_RUNS) ?
            ERS_RUNS : int'(out_cw_q[slot].run_cnt);
        for (int unsigned run = 0; run < ERS_RUNS; run++) begin
          if (out_cw_q[slot].ers.runs[run].len != '0) begin
            if (run >= runs_expected) sets_counted = 1'b0;
            if (run > 0 && int'(out_cw_q[slot].ers.runs[run].start) <= run_end) begin
              sets_ordered = 1'b0;
            end
            run_sum += int'(out_cw_q[slot].ers.runs[run].len);
            runs_given++;
            run_end = int'(out_cw_q[slot].ers.runs[run].start) +
                int'(out_cw_q[slot].ers.runs[run].len);
            if (run_end > int'(result_block.n)) sets_inside = 1'b0;
          end else if (out_cw_q[slot].ers.runs[run] != '0) begin
            sets_valid = 1'b0;
          end
        end
        if (runs_given != runs_expected) sets_counted = 1'b0;
        if (int'(out_cw_q[slot].ers.rho) < ERS_RHO_SAT && int'(out_cw_q[slot].run_cnt) <= ERS_RUNS
            && run_sum != int'(out_cw_q[slot].ers.rho)) begin
          sets_counted = 1'b0;
        end
      end
    end
  end

  // inputs
  a_block_in_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      start && close |-> in_marks.eop_idx < in_marks.sop_idx);

  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (start |-> int'(in_marks.sop_idx) < BEAT_SYMS)
      and (close |-> int'(in_marks.eop_idx) < BEAT_SYMS));

  // results
  a_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid_q == emit_line[LATENCY-1]);

  a_result_ilv :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid_q |-> out_ilv_q == result_block.ilv);

  a_result_sets :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid_q |-> sets_valid && sets_counted);

  a_result_runs :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid_q |-> sets_ordered && sets_inside);

  // cover points
  cp_five_runs :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid_q && five_runs);

  cp_rho_full :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid_q && rho_full);

  cp_run_across_split_beat :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      emit_s6 && start_s6 && ((tally_last_s6 & close_first_s6) != '0));

  cp_run_across_idle :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !valid_s6 ##1 valid_s6 && cont_line[LATENCY-2] && ((tally_last_s6 & close_first_s6) != '0));

endmodule

bind crs_rx_runs crs_rx_runs_chk #(
    .BEAT_SYMS(BEAT_SYMS),
    .LATENCY  (RunsLatency)
) u_crs_rx_runs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_marks(in_marks),
    .out_valid_q(out_valid_q),
    .out_ilv_q(out_ilv_q),
    .out_cw_q(out_cw_q),
    .valid_s6(valid_s6),
    .start_s6(start_s6),
    .emit_s6(emit_s6),
    .tally_last_s6({tally_s6[3].last, tally_s6[2].last, tally_s6[1].last, tally_s6[0].last}),
    .close_first_s6({
      close_cw_s6[3].first, close_cw_s6[2].first, close_cw_s6[1].first, close_cw_s6[0].first
    })
);
