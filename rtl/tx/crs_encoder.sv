module crs_encoder
  import crs_pkg::*;
#(
    parameter  int unsigned GF_M      = 10,
    parameter  int unsigned BEAT_SYMS = 48,
    parameter  int unsigned N_MAX     = 1023,
    parameter  int unsigned GF_POLY   = 32'h409,
    parameter  int unsigned FCR       = 1,
    parameter  int unsigned PAR       = PAR_MAX,
    localparam int unsigned SymsW     = BEAT_SYMS * GF_M
) (
    input logic clk,
    input logic rst_n,
    input logic rst_edge_n,

    input  logic             s_axis_tx_tvalid,
    output logic             s_axis_tx_tready,
    input  logic [SymsW-1:0] s_axis_tx_tdata,

    output logic                      m_axis_tx_tvalid,
    input  logic                      m_axis_tx_tready,
    output logic          [SymsW-1:0] m_axis_tx_tdata,
    output crs_tx_tuser_t             m_axis_tx_tuser,

    input logic         regs_enc_commit_q,
    input crs_profile_t regs_enc_prof_q,

    output logic [TAG_W-1:0] enc_regs_cur_tag_q,
    output logic             enc_regs_pend_q
);

  // message ends lie at least k_min + 2 symbols apart, which leaves SolveCycles a message
  localparam int unsigned SolveCycles = (CW_MIN_CYCLES * BEAT_SYMS - PAR_MAX + 2) / BEAT_SYMS;
  localparam int unsigned Lanes = (PAR_MAX + SolveCycles) / SolveCycles;
  localparam int unsigned SolveLatency = 2 * SolveCycles + 2;
  // the last set of a block can wait ILV_MAX - 1 solves behind the others
  localparam int unsigned QueueWait = (ILV_MAX - 1) * SolveCycles;
  localparam int unsigned DelayBeats = 2 * ((SYN_LATENCY + SolveLatency + QueueWait + 1) / 2);
  localparam int unsigned ParBeats = (ILV_MAX * PAR_MAX + BEAT_SYMS - 1) / BEAT_SYMS;
  localparam int unsigned ParSets = ILV_MAX + (ParBeats + DelayBeats) / SolveCycles;
  localparam int unsigned SlotW = $clog2(BEAT_SYMS + 1);
  localparam int unsigned DegW = $clog2(PAR_MAX);
  localparam int unsigned ParW = $clog2(ILV_MAX * PAR_MAX);
  localparam int unsigned AccW = BLK_W + 1;

  if (PAR < 2 || PAR > PAR_MAX || PAR % 2 != 0) begin : g_par_check
    $error("crs_encoder: PAR must be even and between 2 and PAR_MAX");
  end

  // profile handoff
  logic                    prof_ready_q;
  crs_profile_t            prof_cur_q;
  crs_profile_t            prof_pend_q;
  logic                    prof_pend_valid_q;
  crs_profile_t            prof_next;
  logic         [AccW-1:0] acc_left_q;
  logic                    acc_start_wait_q;
  logic                    acc_transfer;
  logic                    acc_start;
  logic                    acc_idle;
  logic                    adopt;
  logic                    frame_enc_start_d;

  logic         [AccW-1:0] acc_block;

  assign acc_transfer = s_axis_tx_tvalid && s_axis_tx_tready;
  assign acc_block = AccW'(prof_next.k) << prof_next.ilv;
  assign acc_start = acc_transfer && (acc_left_q < AccW'(BEAT_SYMS));
  assign acc_idle = acc_left_q == '0;
  assign prof_next = regs_enc_commit_q ? regs_enc_prof_q
      : prof_pend_valid_q ? prof_pend_q : prof_cur_q;

  // a message adopts at the transfer of its first symbol, an idle encoder at once
  assign adopt = acc_start || (acc_idle && (regs_enc_commit_q || prof_pend_valid_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prof_ready_q      <= 1'b0;
      prof_cur_q        <= '0;
      prof_pend_valid_q <= 1'b0;
    end else if (!prof_ready_q) begin
      prof_ready_q      <= 1'b1;
      prof_cur_q        <= regs_enc_prof_q;
      prof_pend_valid_q <= 1'b0;
    end else if (adopt) begin
      prof_cur_q        <= prof_next;
      prof_pend_valid_q <= 1'b0;
    end else if (regs_enc_commit_q) begin
      prof_pend_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (regs_enc_commit_q) prof_pend_q <= regs_enc_prof_q;
  end

  // message symbols still to be accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_left_q <= '0;
    end else if (acc_start) begin
      acc_left_q <= acc_left_q + acc_block - AccW'(BEAT_SYMS);
    end else if (acc_transfer) begin
      acc_left_q <= acc_left_q - AccW'(BEAT_SYMS);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) acc_start_wait_q <= 1'b0;
    else if (acc_start) acc_start_wait_q <= 1'b1;
    else if (frame_enc_start_d) acc_start_wait_q <= 1'b0;
  end

  // status copies for the register block
  always_ff @(posedge clk or negedge rst_edge_n) begin
    if (!rst_edge_n) begin
      enc_regs_cur_tag_q <= '0;
      enc_regs_pend_q    <= 1'b0;
    end else begin
      enc_regs_cur_tag_q <= prof_cur_q.tag;
      enc_regs_pend_q    <= prof_pend_valid_q;
    end
  end

  // framing
  logic                      insert_frame_hold_q;
  logic                      frame_insert_valid_q;
  logic          [SymsW-1:0] frame_insert_data_q;
  crs_tx_tuser_t             frame_insert_user_q;
  logic          [SlotW-1:0] frame_insert_par_lo_q;
  logic          [SlotW-1:0] frame_insert_par_hi_q;
  logic          [ ParW-1:0] frame_insert_par_top_q;
  logic          [ILV_W-1:0] frame_insert_par_ilv_q;
  logic                      frame_insert_par_last_q;
  logic          [ILV_W-1:0] frame_syn_sop_ilv_q;
  logic                      frame_syn_eop_q;
  logic          [IDX_W-1:0] frame_syn_eop_idx_q;
  logic          [  T_W-1:0] frame_syn_t_q;

  crs_enc_frame #(
      .GF_M     (GF_M),
      .BEAT_SYMS(BEAT_SYMS),
      .N_MAX    (N_MAX)
  ) u_frame (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_axis_tx_tvalid       (s_axis_tx_tvalid),
      .s_axis_tx_tready       (s_axis_tx_tready),
      .s_axis_tx_tdata        (s_axis_tx_tdata),
      .enc_frame_ready_q      (prof_ready_q),
      .enc_frame_prof_q       (prof_cur_q),
      .enc_frame_start_q      (acc_start_wait_q),
      .frame_enc_start_d      (frame_enc_start_d),
      .insert_frame_hold_q    (insert_frame_hold_q),
      .frame_insert_valid_q   (frame_insert_valid_q),
      .frame_insert_data_q    (frame_insert_data_q),
      .frame_insert_user_q    (frame_insert_user_q),
      .frame_insert_par_lo_q  (frame_insert_par_lo_q),
      .frame_insert_par_hi_q  (frame_insert_par_hi_q),
      .frame_insert_par_top_q (frame_insert_par_top_q),
      .frame_insert_par_ilv_q (frame_insert_par_ilv_q),
      .frame_insert_par_last_q(frame_insert_par_last_q),
      .frame_syn_sop_ilv_q    (frame_syn_sop_ilv_q),
      .frame_syn_eop_q        (frame_syn_eop_q),
      .frame_syn_eop_idx_q    (frame_syn_eop_idx_q),
      .frame_syn_t_q          (frame_syn_t_q)
  );

  // message syndromes, each framed beat seen once, one set per codeword of a block
  logic                        syn_in_valid;
  logic                        syn_in_sop;
  logic                        syn_in_eop;
  logic                        syn_solve_valid_q;
  logic [   PAR-1:0][GF_M-1:0] syn_solve_syn_q;
  // verilator lint_off UNUSEDSIGNAL
  // sets arrive in slot order, which only the checker looks at
  logic [SLOT_W-1:0]           syn_solve_slot_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [   T_W-1:0]           syn_solve_t_q;

  assign syn_in_valid = frame_insert_valid_q && !insert_frame_hold_q;
  assign syn_in_sop   = syn_in_valid && frame_insert_user_q.sop;
  assign syn_in_eop   = syn_in_valid && frame_syn_eop_q;

  crs_syndrome #(
      .GF_M     (GF_M),
      .BEAT_SYMS(BEAT_SYMS),
      .PAR      (PAR),
      .GF_POLY  (GF_POLY),
      .FCR      (FCR),
      .CTX_W    (T_W),
      .OUT_GAP  (SolveCycles)
  ) u_syndrome (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (syn_in_valid),
      .in_sym     (frame_insert_data_q),
      .in_sop     (syn_in_sop),
      .in_sop_idx (frame_insert_user_q.sop_idx),
      .in_sop_ilv (frame_syn_sop_ilv_q),
      .in_eop     (syn_in_eop),
      .in_eop_idx (frame_syn_eop_idx_q),
      .in_abort   (1'b0),
      .in_ctx     (frame_syn_t_q),
      .out_valid_q(syn_solve_valid_q),
      .out_syn_q  (syn_solve_syn_q),
      .out_slot_q (syn_solve_slot_q),
      .out_ctx_q  (syn_solve_t_q)
  );

  // parity solve
  logic [Lanes-1:0]           solve_insert_wr_valid_q;
  logic [Lanes-1:0][DegW-1:0] solve_insert_wr_deg_q;
  logic [Lanes-1:0][GF_M-1:0] solve_insert_wr_sym_q;
  logic                       solve_insert_done_q;

  crs_enc_solve #(
      .GF_M   (GF_M),
      .GF_POLY(GF_POLY),
      .FCR    (FCR),
      .LANES  (Lanes),
      .CYCLES (SolveCycles),
      .PAR    (PAR)
  ) u_solve (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .syn_solve_valid_q      (syn_solve_valid_q),
      .syn_solve_syn_q        (syn_solve_syn_q),
      .syn_solve_t_q          (syn_solve_t_q),
      .solve_insert_wr_valid_q(solve_insert_wr_valid_q),
      .solve_insert_wr_deg_q  (solve_insert_wr_deg_q),
      .solve_insert_wr_sym_q  (solve_insert_wr_sym_q),
      .solve_insert_done_q    (solve_insert_done_q)
  );

  // delay line, parity insertion and output
  crs_enc_insert #(
      .GF_M     (GF_M),
      .BEAT_SYMS(BEAT_SYMS),
      .DELAY    (DelayBeats),
      .LANES    (Lanes),
      .SETS     (ParSets),
      .PAR      (PAR)
  ) u_insert (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .frame_insert_valid_q   (frame_insert_valid_q),
      .frame_insert_data_q    (frame_insert_data_q),
      .frame_insert_user_q    (frame_insert_user_q),
      .frame_insert_par_lo_q  (frame_insert_par_lo_q),
      .frame_insert_par_hi_q  (frame_insert_par_hi_q),
      .frame_insert_par_top_q (frame_insert_par_top_q),
      .frame_insert_par_ilv_q (frame_insert_par_ilv_q),
      .frame_insert_par_last_q(frame_insert_par_last_q),
      .insert_frame_hold_q    (insert_frame_hold_q),
      .solve_insert_wr_valid_q(solve_insert_wr_valid_q),
      .solve_insert_wr_deg_q  (solve_insert_wr_deg_q),
      .solve_insert_wr_sym_q  (solve_insert_wr_sym_q),
      .solve_insert_done_q    (solve_insert_done_q),
      .m_axis_tx_tvalid       (m_axis_tx_tvalid),
      .m_axis_tx_tready       (m_axis_tx_tready),
      .m_axis_tx_tdata        (m_axis_tx_tdata),
      .m_axis_tx_tuser        (m_axis_tx_tuser)
  );

endmodule
