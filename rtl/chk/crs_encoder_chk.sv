module crs_encoder_chk
  import crs_pkg::*;
#(
    parameter  int unsigned GF_M      = 10,
    parameter  int unsigned BEAT_SYMS = 48,
    parameter  int unsigned N_MAX     = 1023,
    parameter  int unsigned LANES     = 4,
    parameter  int unsigned SETS      = 3,
    parameter  int unsigned PAR       = PAR_MAX,
    localparam int unsigned SymsW     = BEAT_SYMS * GF_M,
    localparam int unsigned InCntW    = 2,
    localparam int unsigned OffW      = $clog2(BEAT_SYMS),
    localparam int unsigned SkidCntW  = 2,
    localparam int unsigned SlotW     = $clog2(BEAT_SYMS + 1)
) (
    input logic clk,
    // disable iff samples the asynchronous reset by design
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic rst_edge_n,

    input logic             s_axis_tx_tvalid,
    input logic             s_axis_tx_tready,
    input logic [SymsW-1:0] s_axis_tx_tdata,

    input logic                      m_axis_tx_tvalid,
    input logic                      m_axis_tx_tready,
    input logic          [SymsW-1:0] m_axis_tx_tdata,
    input crs_tx_tuser_t             m_axis_tx_tuser,

    input logic                     prof_ready_q,
    // verilator lint_off UNUSEDSIGNAL
    // only n, k and t matter on the transmit side
    input crs_profile_t             prof_cur_q,
    input crs_profile_t             prof_next,
    // verilator lint_on UNUSEDSIGNAL
    input logic                     regs_enc_commit_q,
    input crs_profile_t             regs_enc_prof_q,
    input crs_profile_t             prof_pend_q,
    input logic                     prof_pend_valid_q,
    input logic         [TAG_W-1:0] enc_regs_cur_tag_q,
    input logic                     enc_regs_pend_q,
    input logic                     acc_idle,
    input logic                     acc_start,
    input logic                     acc_start_wait_q,
    input logic                     frame_enc_start_d,

    input logic [InCntW-1:0] in_cnt_q,
    input logic [  OffW-1:0] in_off_q,
    input logic              in_push,
    input logic              in_pop,

    input logic          insert_frame_hold_q,
    input logic          frame_insert_valid_q,
    // verilator lint_off UNUSEDSIGNAL
    // tags are checked on the output by the testbench
    input crs_tx_tuser_t frame_insert_user_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic          frame_insert_par_last_q,

    input logic              syn_solve_valid_q,
    input logic [SLOT_W-1:0] syn_solve_slot_q,
    input logic              om_active_q,
    input logic              om_handoff,
    input logic [ LANES-1:0] solve_insert_wr_valid_q,
    input logic              solve_insert_done_q,

    input logic                set_pop,
    input logic [   ILV_W-1:0] ins_par_ilv,
    input logic                ins_valid,
    input logic [   SlotW-1:0] ins_par_lo,
    input logic [   SlotW-1:0] ins_par_hi,
    input logic [SkidCntW-1:0] skid_cnt_q,
    input logic                skid_push,
    input logic                skid_pop
);

  // The first evaluation in Verilator can show a clock edge at time zero on the random initial
  // values, before the testbench drives any pin, so checks start after a reset seen later.
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    if (!rst_n && ($realtime > 0)) reset_seen <= 1'b1;
  end

  localparam int unsigned LeftW = BLK_W + 1;
  localparam int unsigned LiveW = $clog2(SETS + 1);

  logic adv;

  assign adv = !insert_frame_hold_q;

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic profile_ok(input crs_profile_t prof);
    // verilator lint_on UNUSEDSIGNAL
    // the upper bound on n is constant on builds with N_MAX = 2^10 - 1
    // verilator lint_off CMPCONST
    return (prof.t >= T_W'(1)) && (prof.t <= T_W'(PAR / 2)) && (prof.n - prof.k == N_W'(2 * prof.t))
        && (prof.n >= N_W'(CW_MIN_CYCLES * BEAT_SYMS)) && (prof.n <= N_W'(N_MAX))
        && (prof.ilv <= ILV_W'(2))
        && ((BLK_W'(prof.n) << prof.ilv) <= BLK_W'(64 * BEAT_SYMS));
    // verilator lint_on CMPCONST
  endfunction

  // transmit handshakes
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    s_axis_tx_tvalid && !s_axis_tx_tready |=> s_axis_tx_tvalid && $stable(
      s_axis_tx_tdata
  ));

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    m_axis_tx_tvalid && !m_axis_tx_tready |=>
    m_axis_tx_tvalid && $stable(
      m_axis_tx_tdata
  ) && $stable(
      m_axis_tx_tuser
  ));

  a_out_user :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    m_axis_tx_tvalid |->
    (m_axis_tx_tuser.sop ? (m_axis_tx_tuser.sop_idx < IDX_W'(BEAT_SYMS))
                         : (m_axis_tx_tuser.sop_idx == '0) && (m_axis_tx_tuser.tag == '0)));

  a_ready_after_load :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !prof_ready_q |-> !s_axis_tx_tready);

  // profiles
  logic cur_ok;
  logic next_ok;

  assign cur_ok  = profile_ok(prof_cur_q);
  assign next_ok = profile_ok(prof_next);

  a_profile_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) prof_ready_q |-> cur_ok);

  a_profile_adopted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) acc_start |-> next_ok);

  // newest committed profile
  crs_profile_t committed_q;
  crs_profile_t newest;

  always_ff @(posedge clk) begin
    if (!prof_ready_q || regs_enc_commit_q) committed_q <= regs_enc_prof_q;
  end

  assign newest = regs_enc_commit_q ? regs_enc_prof_q : committed_q;

  a_adopt_at_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    prof_ready_q && acc_start |=> prof_cur_q == $past(
      newest
  ));

  a_adopt_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    prof_ready_q && acc_idle |=> prof_cur_q == $past(
      newest
  ));

  a_hold_in_message :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    prof_ready_q && !acc_start && !acc_idle |=> prof_cur_q == $past(
      prof_cur_q
  ));

  // pending register and status
  logic status_live_q;

  always_ff @(posedge clk or negedge rst_edge_n) begin
    if (!rst_edge_n) begin
      status_live_q <= 1'b0;
    end else begin
      status_live_q <= 1'b1;
    end
  end

  a_pending_newest :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    prof_ready_q && prof_pend_valid_q |-> prof_pend_q == committed_q);

  a_current_newest :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    prof_ready_q && !prof_pend_valid_q |-> prof_cur_q == committed_q);

  a_status_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    status_live_q |->
    enc_regs_cur_tag_q == $past(
      prof_cur_q.tag
  ) && enc_regs_pend_q == $past(
      prof_pend_valid_q
  ));

  a_one_start_waits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      acc_start |-> !acc_start_wait_q);

  a_start_was_accepted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      frame_enc_start_d |-> acc_start_wait_q);

  // input queue
  a_in_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    in_push |-> (in_cnt_q < InCntW'(3)) || in_pop);

  a_in_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) in_pop |-> in_cnt_q != '0);

  a_in_empty_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (in_cnt_q == '0) |-> (in_off_q == '0));

  // block boundaries of the framed beats
  logic             start_n_valid_q;
  logic [LeftW-1:0] start_n_q;
  logic             cw_open_q;
  logic [LeftW-1:0] cw_left_q;
  logic             beat;

  assign beat = frame_insert_valid_q && adv;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_n_valid_q <= 1'b0;
      start_n_q       <= '0;
    end else if (frame_enc_start_d) begin
      start_n_valid_q <= 1'b1;
      start_n_q       <= LeftW'(prof_cur_q.n) << prof_cur_q.ilv;
    end else if (beat && frame_insert_user_q.sop) begin
      start_n_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_open_q <= 1'b0;
      cw_left_q <= '0;
    end else if (beat) begin
      if (frame_insert_user_q.sop) begin
        cw_open_q <= 1'b1;
        cw_left_q <= start_n_q - LeftW'(BEAT_SYMS) + LeftW'(frame_insert_user_q.sop_idx);
      end else begin
        cw_open_q <= cw_left_q > LeftW'(BEAT_SYMS);
        cw_left_q <= cw_left_q - LeftW'(BEAT_SYMS);
      end
    end
  end

  a_sop_has_profile :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    beat && frame_insert_user_q.sop |-> start_n_valid_q);

  a_first_at_slot0 :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    beat && !cw_open_q |-> frame_insert_user_q.sop && (frame_insert_user_q.sop_idx == '0));

  a_no_sop_inside :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    beat && cw_open_q && (cw_left_q >= LeftW'(BEAT_SYMS)) |-> !frame_insert_user_q.sop);

  a_sop_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    beat && cw_open_q && (cw_left_q < LeftW'(BEAT_SYMS)) |->
    frame_insert_user_q.sop && (LeftW'(frame_insert_user_q.sop_idx) == cw_left_q));

  a_end_marked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    beat |-> frame_insert_par_last_q == (cw_open_q && (cw_left_q <= LeftW'(BEAT_SYMS))));

  // solver takes one codeword at a time, the sets of a block in slot order
  logic [SLOT_W-1:0] last_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_slot_q <= SLOT_W'(ILV_MAX - 1);
    else if (syn_solve_valid_q) last_slot_q <= syn_solve_slot_q;
  end

  a_solve_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    syn_solve_valid_q |-> !om_active_q || om_handoff);

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    syn_solve_valid_q |-> (syn_solve_slot_q == '0) || (syn_solve_slot_q == last_slot_q + 1'b1));

  // parity sets are written before use and never overwritten, a block frees its I sets at once
  logic [LiveW-1:0] live_q;
  logic [LiveW-1:0] pop_sets;

  logic [LiveW-1:0] ins_sets;

  assign ins_sets = LiveW'(ilv_depth(ins_par_ilv));
  assign pop_sets = set_pop ? ins_sets : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= '0;
    else live_q <= live_q + LiveW'(solve_insert_done_q) - pop_sets;
  end

  a_set_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    (|solve_insert_wr_valid_q) |-> live_q < LiveW'(SETS));

  a_parity_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    adv && ins_valid && (ins_par_hi != ins_par_lo) |-> live_q >= ins_sets);

  // output skid
  a_skid_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    skid_push |-> (skid_cnt_q < SkidCntW'(2)) || skid_pop);

  a_skid_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) skid_cnt_q <= SkidCntW'(2));

endmodule

bind crs_encoder crs_encoder_chk #(
    .GF_M     (GF_M),
    .BEAT_SYMS(BEAT_SYMS),
    .N_MAX    (N_MAX),
    .LANES    (Lanes),
    .SETS     (ParSets),
    .PAR      (PAR)
) u_crs_encoder_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .rst_edge_n             (rst_edge_n),
    .s_axis_tx_tvalid       (s_axis_tx_tvalid),
    .s_axis_tx_tready       (s_axis_tx_tready),
    .s_axis_tx_tdata        (s_axis_tx_tdata),
    .m_axis_tx_tvalid       (m_axis_tx_tvalid),
    .m_axis_tx_tready       (m_axis_tx_tready),
    .m_axis_tx_tdata        (m_axis_tx_tdata),
    .m_axis_tx_tuser        (m_axis_tx_tuser),
    .prof_ready_q           (prof_ready_q),
    .prof_cur_q             (prof_cur_q),
    .prof_next              (prof_next),
    .regs_enc_commit_q      (regs_enc_commit_q),
    .regs_enc_prof_q        (regs_enc_prof_q),
    .prof_pend_q            (prof_pend_q),
    .prof_pend_valid_q      (prof_pend_valid_q),
    .enc_regs_cur_tag_q     (enc_regs_cur_tag_q),
    .enc_regs_pend_q        (enc_regs_pend_q),
    .acc_idle               (acc_idle),
    .acc_start              (acc_start),
    .acc_start_wait_q       (acc_start_wait_q),
    .frame_enc_start_d      (frame_enc_start_d),
    .in_cnt_q               (u_frame.in_cnt_q),
    .in_off_q               (u_frame.in_off_q),
    .in_push                (u_frame.in_push),
    .in_pop                 (u_frame.in_pop),
    .insert_frame_hold_q    (insert_frame_hold_q),
    .frame_insert_valid_q   (frame_insert_valid_q),
    .frame_insert_user_q    (frame_insert_user_q),
    .frame_insert_par_last_q(frame_insert_par_last_q),
    .syn_solve_valid_q      (syn_solve_valid_q),
    .syn_solve_slot_q       (syn_solve_slot_q),
    .om_active_q            (u_solve.om_active_q),
    .om_handoff             (u_solve.om_handoff),
    .solve_insert_wr_valid_q(solve_insert_wr_valid_q),
    .solve_insert_done_q    (solve_insert_done_q),
    .set_pop                (u_insert.set_pop),
    .ins_par_ilv            (u_insert.dl_rd_word.par_ilv),
    .ins_valid              (u_insert.ins_valid),
    .ins_par_lo             (u_insert.dl_rd_word.par_lo),
    .ins_par_hi             (u_insert.dl_rd_word.par_hi),
    .skid_cnt_q             (u_insert.skid_cnt_q),
    .skid_push              (u_insert.skid_push),
    .skid_pop               (u_insert.skid_pop)
);
