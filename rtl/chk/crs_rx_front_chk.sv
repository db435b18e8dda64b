module crs_rx_front_chk
  import crs_pkg::*;
#(
    parameter  int unsigned GF_M      = 10,
    parameter  int unsigned BEAT_SYMS = 48,
    localparam int unsigned RxInW     = BEAT_SYMS * GF_M * (1 + REL_W)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                rst_edge_n,
    input logic                                s_axis_rx_tvalid,
    input logic                                s_axis_rx_tready,
    input logic             [       RxInW-1:0] s_axis_rx_tdata,
    input logic             [RX_IN_USER_W-1:0] s_axis_rx_tuser,
    input crs_marks_t                          front_rx_marks_q,
    input logic                                start_s2,
    input logic                                rej_s2,
    input logic                                regs_front_commit_q,
    input crs_profile_t                        regs_front_prof_q,
    input logic             [       TAG_W-1:0] front_regs_cur_tag_q,
    input logic                                pend_valid_s1,
    input logic             [   BEAT_SYMS-1:0] front_rx_ers_q,
    input logic                                accept_s1,
    input crs_burst_marks_t                    burst_s1,
    input logic                                accept_s2,
    input logic                                mark_valid_s2,
    input logic                                mark_err_s2,
    input logic                                burst_open_s2
);

  // The first evaluation in Verilator can show a clock edge at time zero on the random initial
  // values, before the testbench drives any pin, so checks start after a reset seen later.
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    if (!rst_n && ($realtime > 0)) reset_seen <= 1'b1;
  end

  localparam int unsigned ReadyWaitMax = 4;
  localparam int unsigned ReadyWaitW = $clog2(ReadyWaitMax + 1);

  // only some mark fields are checked here
  // verilator lint_off UNUSEDSIGNAL
  crs_marks_t marks;
  // verilator lint_on UNUSEDSIGNAL
  logic       rx_accept;

  assign marks = front_rx_marks_q;
  assign rx_accept = s_axis_rx_tvalid && s_axis_rx_tready;

  // tready during and after reset
  logic [ReadyWaitW-1:0] ready_wait;
  logic                  chk_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_wait <= '0;
    end else if (ready_wait != ReadyWaitW'(ReadyWaitMax)) begin
      ready_wait <= ready_wait + 1'b1;
    end
  end

  // checks are gated by a flop rather than by rst_n itself, to keep the reset net asynchronous only
  assign chk_live = reset_seen && (ready_wait != '0);

  a_ready_low_in_reset :
  assert property (@(posedge clk) reset_seen && !chk_live |-> !s_axis_rx_tready);

  a_ready_after_load :
  assert property (@(posedge clk) disable iff (!chk_live)
      (ready_wait == ReadyWaitW'(ReadyWaitMax)) |-> s_axis_rx_tready);

  a_ready_stays :
  assert property (@(posedge clk) disable iff (!chk_live) s_axis_rx_tready |=> s_axis_rx_tready);

  // a stalled source keeps its beat
  logic                    source_stalled;
  logic                    stalled_prev;
  logic [       RxInW-1:0] tdata_prev;
  logic [RX_IN_USER_W-1:0] tuser_prev;

  assign source_stalled = s_axis_rx_tvalid && !s_axis_rx_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_prev <= 1'b0;
    end else begin
      stalled_prev <= source_stalled;
    end
  end

  always_ff @(posedge clk) begin
    if (source_stalled) begin
      tdata_prev <= s_axis_rx_tdata;
      tuser_prev <= s_axis_rx_tuser;
    end
  end

  a_source_holds :
  assert property (@(posedge clk) disable iff (!chk_live)
      stalled_prev |-> (s_axis_rx_tvalid && (s_axis_rx_tdata == tdata_prev) &&
                        (s_axis_rx_tuser == tuser_prev)));

  // one row per cycle at a fixed latency
  logic [        ROW_W-1:0] row_prev;
  logic [FRONT_LATENCY-1:0] accept_hist;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_prev    <= '0;
      accept_hist <= '0;
    end else begin
      row_prev    <= marks.row;
      accept_hist <= {accept_hist[FRONT_LATENCY-2:0], rx_accept};
    end
  end

  a_row_counts :
  assert property (@(posedge clk) disable iff (!chk_live) marks.row == row_prev + 1'b1);

  a_row_latency :
  assert property (@(posedge clk) disable iff (!chk_live)
      marks.valid == accept_hist[FRONT_LATENCY-1]);

  // starts
  a_one_start_s2 :
  assert property (@(posedge clk) disable iff (!chk_live) !(start_s2 && rej_s2));

  a_no_sop_with_rej :
  assert property (@(posedge clk) disable iff (!chk_live) !(marks.sop && marks.rej));

  a_start_on_beat :
  assert property (@(posedge clk) disable iff (!chk_live) (marks.sop || marks.rej) |-> marks.valid);

  // open codeword as seen on the output rows
  logic         open_chk;
  crs_profile_t open_prof_chk;
  crs_kind_e    open_kind_chk;
  logic         new_ends;
  logic         old_ends;
  logic         open_chk_d;

  assign new_ends   = marks.eop && marks.sop && (marks.eop_idx >= marks.sop_idx);
  assign old_ends   = marks.eop && !new_ends;
  assign open_chk_d = marks.sop ? !new_ends : (open_chk && !old_ends && !marks.abort);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_chk <= 1'b0;
    end else begin
      open_chk <= open_chk_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_prof_chk <= '0;
      open_kind_chk <= KIND_PAYLOAD;
    end else if (marks.sop) begin
      open_prof_chk <= marks.sop_prof;
      open_kind_chk <= marks.sop_kind;
    end
  end

  a_abort_while_open :
  assert property (@(posedge clk) disable iff (!chk_live) marks.abort |-> open_chk);

  a_eop_while_open :
  assert property (@(posedge clk) disable iff (!chk_live) old_ends |-> (open_chk && !marks.abort));

  a_start_closes_open :
  assert property (@(posedge clk) disable iff (!chk_live)
      (open_chk && (marks.sop || marks.rej)) |-> (marks.abort || old_ends));

  a_eop_prof_old :
  assert property (@(posedge clk) disable iff (!chk_live)
      old_ends |-> (marks.eop_prof == open_prof_chk));

  a_eop_prof_new :
  assert property (@(posedge clk) disable iff (!chk_live)
      new_ends |-> (marks.eop_prof == marks.sop_prof));

  // burst marks of the beat in stage 1, against the state before it
  localparam logic [IDX_W:0] IdxLimit = (IDX_W + 1)'(BEAT_SYMS);

  crs_burst_marks_t burst;
  logic             start_in;
  logic             end_in;
  logic             index_err;
  logic             err_start_open;
  logic             err_end_closed;
  logic             err_open_order;
  logic             err_closed_order;
  logic             mark_err_d;

  assign burst = burst_s1;
  assign start_in = burst.burst_start && ({1'b0, burst.burst_start_idx} < IdxLimit);
  assign end_in = burst.burst_end && ({1'b0, burst.burst_end_idx} < IdxLimit);
  assign index_err = (burst.burst_start && !start_in) || (burst.burst_end && !end_in);
  assign err_start_open = burst_open_s2 && start_in && !end_in;
  assign err_end_closed = !burst_open_s2 && end_in && !start_in;
  assign err_open_order = burst_open_s2 && start_in && end_in &&
      (burst.burst_start_idx <= burst.burst_end_idx);
  assign err_closed_order = !burst_open_s2 && start_in && end_in &&
      (burst.burst_end_idx < burst.burst_start_idx);
  assign mark_err_d = accept_s1 &&
      (index_err || err_start_open || err_end_closed || err_open_order || err_closed_order);

  a_marks_in_step :
  assert property (@(posedge clk) disable iff (!chk_live) mark_valid_s2 == accept_s2);

  a_marker_error :
  assert property (@(posedge clk) disable iff (!chk_live) mark_err_d |=> mark_err_s2);

  a_no_marker_error :
  assert property (@(posedge clk) disable iff (!chk_live) !mark_err_d |=> !mark_err_s2);

  a_marker_error_on_beat :
  assert property (@(posedge clk) disable iff (!chk_live) marks.mark_err |-> marks.valid);

  // erasure bits only on symbols of payload codewords with ers_max above zero
  logic                 old_ers;
  logic                 new_ers;
  logic [BEAT_SYMS-1:0] ers_allowed;

  assign old_ers = open_chk && (open_kind_chk == KIND_PAYLOAD) && (open_prof_chk.ers_max != '0);
  assign new_ers = marks.sop && (marks.sop_kind == KIND_PAYLOAD) && (marks.sop_prof.ers_max != '0);

  always_comb begin
    for (int unsigned lane = 0; lane < BEAT_SYMS; lane++) begin
      ers_allowed[lane] = (old_ers && (!old_ends || (IDX_W'(lane) <= marks.eop_idx)) &&
          (!(marks.sop || marks.rej) || (IDX_W'(lane) < marks.sop_idx))) ||
          (new_ers && (IDX_W'(lane) >= marks.sop_idx) &&
          (!new_ends || (IDX_W'(lane) <= marks.eop_idx)));
    end
  end

  a_ers_in_codewords :
  assert property (@(posedge clk) disable iff (!chk_live)
      marks.valid |-> ((front_rx_ers_q & ~ers_allowed) == '0));

  // newest commit
  // The register block holds its profile output from one commit to the next,
  // and the profile at the first edge after rst_n is loaded like a commit.
  crs_profile_t                     newest_prof_q;
  crs_profile_t [FRONT_LATENCY-2:0] newest_hist_q;
  logic                             newest_loaded_q;
  logic         [FRONT_LATENCY-2:0] newest_age_q;
  logic         [              1:0] tag_live_q;
  logic         [        TAG_W-1:0] cur_tag_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_loaded_q <= 1'b0;
      newest_age_q    <= '0;
    end else begin
      newest_loaded_q <= 1'b1;
      newest_age_q    <= {newest_age_q[FRONT_LATENCY-3:0], newest_loaded_q};
    end
  end

  always_ff @(posedge clk) begin
    if (!newest_loaded_q || regs_front_commit_q) begin
      newest_prof_q <= regs_front_prof_q;
    end
    newest_hist_q <= {newest_hist_q[FRONT_LATENCY-3:0], newest_prof_q};
  end

  // The status copy may leave reset later than the datapath, and its first edge
  // copies the current profile whatever was committed in between, so that edge
  // is not checked.
  always_ff @(posedge clk or negedge rst_edge_n) begin
    if (!rst_edge_n) begin
      tag_live_q <= '0;
    end else begin
      tag_live_q <= {tag_live_q[0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    cur_tag_prev_q <= front_regs_cur_tag_q;
  end

  // a header takes the newest profile at depth 1
  crs_profile_t newest_start_prof;

  always_comb begin
    newest_start_prof = newest_hist_q[FRONT_LATENCY-2];
    if (marks.sop_kind == KIND_HEADER) newest_start_prof.ilv = '0;
  end

  a_start_newest_commit :
  assert property (@(posedge clk) disable iff (!chk_live)
      marks.sop && newest_age_q[FRONT_LATENCY-2] |-> (marks.sop_prof == newest_start_prof));

  a_header_single :
  assert property (@(posedge clk) disable iff (!chk_live)
      ((marks.sop || marks.rej) && (marks.sop_kind == KIND_HEADER) |-> (marks.sop_prof.ilv == '0))
      and (marks.eop && (marks.eop_kind == KIND_HEADER) |-> (marks.eop_prof.ilv == '0)));

  a_depth_known :
  assert property (@(posedge clk) disable iff (!chk_live)
      (marks.sop |-> (marks.sop_prof.ilv != '1)) and (marks.eop |-> (marks.eop_prof.ilv != '1)));

  a_tag_change_newest :
  assert property (@(posedge clk) disable iff (!chk_live)
      tag_live_q[1] && newest_age_q[0] && (front_regs_cur_tag_q != cur_tag_prev_q) |->
      (front_regs_cur_tag_q == newest_hist_q[0].tag));

  // queue entries in order, I for each block
  logic              entry_alloc;
  logic [QIDX_W-1:0] entry_chk;

  assign entry_alloc = marks.eop && !marks.eop_overrun;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_chk <= '0;
    end else if (entry_alloc) begin
      entry_chk <= entry_chk + QIDX_W'(ilv_depth(marks.eop_prof.ilv));
    end
  end

  a_entry_order :
  assert property (@(posedge clk) disable iff (!chk_live)
      entry_alloc |-> (marks.eop_entry == entry_chk));

  // beats and cycles of the open block
  logic [ROW_W-1:0] open_beats_q;
  logic [ROW_W-1:0] close_beats;
  logic [ROW_W-1:0] close_cycles;
  logic [IDX_W-1:0] start_lane_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_beats_q <= '0;
    end else if (marks.sop) begin
      open_beats_q <= ROW_W'(1);
    end else if (marks.valid) begin
      open_beats_q <= open_beats_q + 1'b1;
    end
  end

  assign close_beats = open_beats_q + 1'b1;
  assign close_cycles = marks.row - marks.eop_start_row + 1'b1;
  assign start_lane_mask = IDX_W'(ilv_depth(marks.sop_prof.ilv) - 1'b1);

  // cover points
  cp_split_switch :
  cover property (@(posedge clk) disable iff (!chk_live)
      old_ends && marks.sop && (marks.eop_prof != marks.sop_prof));

  cp_split_depths :
  cover property (@(posedge clk) disable iff (!chk_live)
      old_ends && marks.sop && (marks.eop_prof.ilv != marks.sop_prof.ilv));

  cp_block_four :
  cover property (@(posedge clk) disable iff (!chk_live)
      marks.eop && (marks.eop_prof.ilv == ILV_W'(2)));

  cp_split_four_to_two :
  cover property (@(posedge clk) disable iff (!chk_live)
      old_ends && marks.sop && (marks.eop_prof.ilv == ILV_W'(2)) &&
      (marks.sop_prof.ilv == ILV_W'(1)));

  // 3,072 symbols from past lane 0 take 65 beats on the large build
  cp_block_longest_span :
  cover property (@(posedge clk) disable iff (!chk_live)
      old_ends && (close_beats == ROW_W'(65)) && (close_cycles == ROW_W'(65 + CW_GAP_MAX)));

  cp_start_off_slot :
  cover property (@(posedge clk) disable iff (!chk_live)
      marks.sop && (marks.sop_kind == KIND_PAYLOAD) &&
      ((marks.sop_idx & start_lane_mask) != '0));

  cp_commit_at_start :
  cover property (@(posedge clk) disable iff (!chk_live)
      regs_front_commit_q && rx_accept && s_axis_rx_tuser[0]);

  cp_burst_split :
  cover property (@(posedge clk) disable iff (!chk_live)
      marks.valid && old_ends && marks.sop && front_rx_ers_q[marks.eop_idx] &&
      front_rx_ers_q[marks.sop_idx]);

  cp_err_start_open :
  cover property (@(posedge clk) disable iff (!chk_live) accept_s1 && err_start_open);

  cp_err_end_closed :
  cover property (@(posedge clk) disable iff (!chk_live) accept_s1 && err_end_closed);

  cp_err_open_order :
  cover property (@(posedge clk) disable iff (!chk_live) accept_s1 && err_open_order);

  cp_err_closed_order :
  cover property (@(posedge clk) disable iff (!chk_live) accept_s1 && err_closed_order);

  cp_err_index :
  cover property (@(posedge clk) disable iff (!chk_live) accept_s1 && index_err);

  cp_commit_back_to_back :
  cover property (@(posedge clk) disable iff (!chk_live) regs_front_commit_q && pend_valid_s1);

endmodule

bind crs_rx_front crs_rx_front_chk #(
    .GF_M     (GF_M),
    .BEAT_SYMS(BEAT_SYMS)
) u_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .rst_edge_n          (rst_edge_n),
    .s_axis_rx_tvalid    (s_axis_rx_tvalid),
    .s_axis_rx_tready    (s_axis_rx_tready),
    .s_axis_rx_tdata     (s_axis_rx_tdata),
    .s_axis_rx_tuser     (s_axis_rx_tuser),
    .front_rx_marks_q    (front_rx_marks_q),
    .start_s2            (start_s2),
    .rej_s2              (rej_s2),
    .regs_front_commit_q (regs_front_commit_q),
    .regs_front_prof_q   (regs_front_prof_q),
    .front_regs_cur_tag_q(front_regs_cur_tag_q),
    .pend_valid_s1       (pend_valid_s1),
    .front_rx_ers_q      (front_rx_ers_q),
    .accept_s1           (accept_s1),
    .burst_s1            (user_s1.burst),
    .accept_s2           (accept_s2),
    .mark_valid_s2       (mark_valid_s2),
    .mark_err_s2         (mark_err_s2),
    .burst_open_s2       (burst_open_s2)
);
