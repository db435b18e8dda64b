module crs_rsfec_top
  import crs_pkg::*;
#(
    parameter  int unsigned GF_M              = 10,
    parameter  int unsigned BEAT_SYMS         = 48,
    parameter  int unsigned N_MAX             = 1023,
    parameter  int unsigned ETA_MAX           = 5,
    parameter  int unsigned GF_POLY           = 32'h409,
    parameter  int unsigned FCR               = 1,
    parameter  int unsigned RESET_N           = 544,
    parameter  int unsigned RESET_K           = 514,
    parameter  int unsigned RESET_TAG         = 0,
    parameter  int unsigned CHASE_LANES       = 8,
    parameter  int unsigned HDR_CONTEXTS      = HDR_SEQ_MAX,
    parameter  int unsigned HDR_ROWS          = HDR_ROWS_MAX,
    parameter  int unsigned HDR_BITS          = HDR_BITS_MAX,
    parameter  int unsigned T_LIMIT           = T_MAX,
    parameter  int unsigned ILV_LIMIT         = ILV_MAX,
    parameter  int unsigned CHIEN_REPLAY      = HARD_LATENCY,
    parameter  int unsigned CHIEN_TAGS        = 16,
    parameter  int unsigned CHIEN_PICKS       = 2,
    parameter  int unsigned CHASE_QUEUE_DEPTH = 32,
    parameter  int unsigned CHASE_CONTEXTS    = 4,
    localparam int unsigned SymsW             = BEAT_SYMS * GF_M,
    localparam int unsigned RxInW             = SymsW * (1 + REL_W)
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,

    input  logic                    s_axis_rx_tvalid,
    output logic                    s_axis_rx_tready,
    input  logic [       RxInW-1:0] s_axis_rx_tdata,
    input  logic [RX_IN_USER_W-1:0] s_axis_rx_tuser,

    output logic                     m_axis_rx_tvalid,
    output logic [        SymsW-1:0] m_axis_rx_tdata,
    output logic [RX_OUT_USER_W-1:0] m_axis_rx_tuser,

    input  logic             s_axis_tx_tvalid,
    output logic             s_axis_tx_tready,
    input  logic [SymsW-1:0] s_axis_tx_tdata,

    output logic                     m_axis_tx_tvalid,
    input  logic                     m_axis_tx_tready,
    output logic [        SymsW-1:0] m_axis_tx_tdata,
    output logic [TX_OUT_USER_W-1:0] m_axis_tx_tuser,

    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    output logic irq
);

  // hard path sized by the code limit
  localparam int unsigned Par = 2 * T_LIMIT;
  localparam int unsigned BmStages = (Par + CW_MIN_CYCLES - 1) / CW_MIN_CYCLES;
  localparam int unsigned BmIters = (Par + BmStages - 1) / BmStages;
  localparam int unsigned ErsStages = (Par + CW_MIN_CYCLES) / CW_MIN_CYCLES;
  localparam int unsigned ErsIters = (Par + ErsStages) / ErsStages;

  // A stored word keeps the corrections of a rescue (the 2t errata of its decode and the
  // flipped LRS) and the header masks that share its bits. Below T_MAX both are
  // cut to what the build can produce.
  localparam int unsigned CorrW = $bits(crs_corr_t);
  localparam int unsigned MaskCorrs = (HDR_BITS + CorrW - 1) / CorrW;
  localparam int unsigned CorrLimit = (T_LIMIT == T_MAX) ? CORR_MAX :
      ((2 * T_LIMIT + ETA_MAX > MaskCorrs) ? 2 * T_LIMIT + ETA_MAX : MaskCorrs);

  if (T_LIMIT < 1 || T_LIMIT > T_MAX || (RESET_N - RESET_K) / 2 > T_LIMIT) begin : g_limit_check
    $error("crs_rsfec_top: T_LIMIT must lie between 1 and T_MAX and cover the reset profile");
  end

  // the profile fields are N_W bits wide, so a wider value would wrap unseen
  if (RESET_N >= (1 << N_W) || RESET_K >= (1 << N_W)) begin : g_reset_width_check
    $error("crs_rsfec_top: RESET_N and RESET_K must fit the N_W bits of a profile");
  end

  localparam crs_profile_t ResetProfile = '{
      ers_max: '0,
      ilv: '0,
      tag: TAG_W'(RESET_TAG),
      hbank: HBANK_NONE,
      soft_en: 1'b0,
      eta: '0,
      t: T_W'((RESET_N - RESET_K) / 2),
      k: N_W'(RESET_K),
      n: N_W'(RESET_N)
  };

  // resets
  logic dp_rst_n;
  logic dp_rst_edge_n;
  logic apb_rst_n;
  logic apb_rst_edge_n;

  crs_reset_sync u_dp_reset_sync (
      .clk       (clk),
      .arst_n    (rst_n),
      .rst_n     (dp_rst_n),
      .rst_edge_n(dp_rst_edge_n)
  );

  crs_reset_sync u_apb_reset_sync (
      .clk       (clk),
      .arst_n    (presetn),
      .rst_n     (apb_rst_n),
      .rst_edge_n(apb_rst_edge_n)
  );

  // header banks
  logic            [      1:0][  HDR_ROWS-1:0][HDR_BITS-1:0] regs_hdr_hbank_rows_q;
  crs_hbank_desc_t [      1:0]                               regs_hdr_hbank_desc_q;
  logic            [      1:0][HDR_SYMS_W-1:0]               regs_front_hbank_syms_q;
  logic            [      1:0]                               front_regs_hbank_use_q;
  logic            [      1:0]                               hdr_regs_hbank_busy_q;

  // register block
  logic                                                      regs_front_commit_q;
  crs_profile_t                                              regs_front_prof_q;
  logic            [      1:0]                               regs_front_hbank_valid_q;
  logic                                                      regs_enc_commit_q;
  crs_profile_t                                              regs_enc_prof_q;
  logic            [TAG_W-1:0]                               front_regs_cur_tag_q;
  logic                                                      front_regs_pend_q;
  logic            [TAG_W-1:0]                               enc_regs_cur_tag_q;
  logic                                                      enc_regs_pend_q;

  crs_regs #(
      .BEAT_SYMS    (BEAT_SYMS),
      .N_MAX        (N_MAX),
      .ETA_MAX      (ETA_MAX),
      .GF_M         (GF_M),
      .HDR_ROWS     (HDR_ROWS),
      .HDR_BITS     (HDR_BITS),
      .HDR_SEQS     (HDR_CONTEXTS),
      .T_LIMIT      (T_LIMIT),
      .ILV_LIMIT    (ILV_LIMIT),
      .RESET_PROFILE(ResetProfile)
  ) u_regs (
      .clk                     (clk),
      .rst_n                   (apb_rst_n),
      .rst_edge_n              (apb_rst_edge_n),
      .dp_rst_edge_n           (dp_rst_edge_n),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_paddr               (apb_paddr),
      .apb_pwdata              (apb_pwdata),
      .apb_pstrb               (apb_pstrb),
      .apb_pprot               (apb_pprot),
      .apb_prdata              (apb_prdata),
      .apb_pready              (apb_pready),
      .apb_pslverr             (apb_pslverr),
      .regs_front_commit_q     (regs_front_commit_q),
      .regs_front_prof_q       (regs_front_prof_q),
      .regs_front_hbank_valid_q(regs_front_hbank_valid_q),
      .regs_enc_commit_q       (regs_enc_commit_q),
      .regs_enc_prof_q         (regs_enc_prof_q),
      .front_regs_cur_tag_q    (front_regs_cur_tag_q),
      .front_regs_pend_q       (front_regs_pend_q),
      .enc_regs_cur_tag_q      (enc_regs_cur_tag_q),
      .enc_regs_pend_q         (enc_regs_pend_q),
      .regs_hdr_hbank_rows_q   (regs_hdr_hbank_rows_q),
      .regs_hdr_hbank_desc_q   (regs_hdr_hbank_desc_q),
      .regs_front_hbank_syms_q (regs_front_hbank_syms_q),
      .front_regs_hbank_use_q  (front_regs_hbank_use_q),
      .hdr_regs_hbank_busy_q   (hdr_regs_hbank_busy_q),
      .out_regs_evt_valid_q    (m_axis_rx_tvalid),
      .out_regs_evt_q          (m_axis_rx_tuser),
      .irq                     (irq)
  );

  // receive front end
  crs_marks_t                            front_rx_marks_q;
  logic           [           SymsW-1:0] front_rx_hard_q;
  logic           [           SymsW-1:0] front_rx_second_q;
  logic           [BEAT_SYMS*CONF_W-1:0] front_rx_conf_q;
  logic           [    SymsW*CONF_W-1:0] front_rx_bitconf_q;
  logic           [       BEAT_SYMS-1:0] front_rx_ers_q;

  // erasure runs of each payload block
  logic                                  front_ers_valid_q;
  logic           [           ILV_W-1:0] front_ers_ilv_q;
  crs_ers_count_t [         ILV_MAX-1:0] front_ers_cw_q;

  crs_rx_front #(
      .GF_M     (GF_M),
      .BEAT_SYMS(BEAT_SYMS),
      .N_MAX    (N_MAX)
  ) u_rx_front (
      .clk                     (clk),
      .rst_n                   (dp_rst_n),
      .rst_edge_n              (dp_rst_edge_n),
      .s_axis_rx_tvalid        (s_axis_rx_tvalid),
      .s_axis_rx_tready        (s_axis_rx_tready),
      .s_axis_rx_tdata         (s_axis_rx_tdata),
      .s_axis_rx_tuser         (s_axis_rx_tuser),
      .regs_front_commit_q     (regs_front_commit_q),
      .regs_front_prof_q       (regs_front_prof_q),
      .regs_front_hbank_valid_q(regs_front_hbank_valid_q),
      .regs_front_hbank_syms_q (regs_front_hbank_syms_q),
      .front_regs_hbank_use_q  (front_regs_hbank_use_q),
      .front_regs_cur_tag_q    (front_regs_cur_tag_q),
      .front_regs_pend_q       (front_regs_pend_q),
      .front_rx_marks_q        (front_rx_marks_q),
      .front_rx_hard_q         (front_rx_hard_q),
      .front_rx_second_q       (front_rx_second_q),
      .front_rx_conf_q         (front_rx_conf_q),
      .front_rx_bitconf_q      (front_rx_bitconf_q),
      .front_rx_ers_q          (front_rx_ers_q),
      .front_ers_valid_q       (front_ers_valid_q),
      .front_ers_ilv_q         (front_ers_ilv_q),
      .front_ers_cw_q          (front_ers_cw_q)
  );

  // syndromes of payload codewords
  logic                                 syn_sop;
  logic                                 syn_eop;
  logic                                 syn_abort;
  crs_hard_ctx_t                        syn_in_ctx;
  logic                                 syn_bm_valid_q;
  logic          [   Par-1:0][GF_M-1:0] syn_bm_syn_q;
  crs_hard_ctx_t                        syn_out_ctx_q;
  logic          [SLOT_W-1:0]           syn_out_slot_q;
  crs_hard_ctx_t                        syn_bm_ctx_q;

  assign syn_sop = front_rx_marks_q.sop && (front_rx_marks_q.sop_kind == KIND_PAYLOAD);
  assign syn_eop = front_rx_marks_q.eop && (front_rx_marks_q.eop_kind == KIND_PAYLOAD);
  assign syn_abort = front_rx_marks_q.abort && (front_rx_marks_q.abort_kind == KIND_PAYLOAD);
  assign syn_in_ctx = '{
          prof: front_rx_marks_q.eop_prof,
          slot: '0,
          entry: front_rx_marks_q.eop_entry,
          start_row: front_rx_marks_q.eop_start_row
      };

  crs_syndrome #(
      .GF_M     (GF_M),
      .BEAT_SYMS(BEAT_SYMS),
      .PAR      (Par),
      .GF_POLY  (GF_POLY),
      .FCR      (FCR),
      .CTX_W    ($bits(crs_hard_ctx_t)),
      .OUT_GAP  (CW_MIN_CYCLES)
  ) u_rx_syndrome (
      .clk        (clk),
      .rst_n      (dp_rst_n),
      .in_valid   (front_rx_marks_q.valid),
      .in_sym     (front_rx_hard_q),
      .in_sop     (syn_sop),
      .in_sop_idx (front_rx_marks_q.sop_idx),
      .in_sop_ilv (front_rx_marks_q.sop_prof.ilv),
      .in_eop     (syn_eop),
      .in_eop_idx (front_rx_marks_q.eop_idx),
      .in_abort   (syn_abort),
      .in_ctx     (syn_in_ctx),
      .out_valid_q(syn_bm_valid_q),
      .out_syn_q  (syn_bm_syn_q),
      .out_ctx_q  (syn_out_ctx_q),
      .out_slot_q (syn_out_slot_q)
  );

  // each codeword of a block owns the entry after its predecessor's
  always_comb begin
    syn_bm_ctx_q       = syn_out_ctx_q;
    syn_bm_ctx_q.slot  = syn_out_slot_q;
    syn_bm_ctx_q.entry = syn_out_ctx_q.entry + QIDX_W'(syn_out_slot_q);
  end

  // syndromes paired with their runs
  localparam int unsigned ErsQueueDelay = 2;

  logic                             queue_ers_valid_q;
  logic         [Par-1:0][GF_M-1:0] queue_ers_syn_q;
  crs_ers_in_t                      queue_ers_in_q;
  crs_ers_ctx_t                     queue_ers_ctx_q;

  crs_ers_queue #(
      .GF_M     (GF_M),
      .PAR      (Par),
      .ILV_LIMIT(ILV_LIMIT),
      .SYN_DELAY(ErsQueueDelay)
  ) u_ers_queue (
      .clk          (clk),
      .rst_n        (dp_rst_n),
      .in_syn_valid (syn_bm_valid_q),
      .in_syn       (syn_bm_syn_q),
      .in_syn_ctx   (syn_bm_ctx_q),
      .in_runs_valid(front_ers_valid_q),
      .in_runs_ilv  (front_ers_ilv_q),
      .in_runs_cw   (front_ers_cw_q),
      .out_valid_q  (queue_ers_valid_q),
      .out_syn_q    (queue_ers_syn_q),
      .out_ers_q    (queue_ers_in_q),
      .out_ctx_q    (queue_ers_ctx_q)
  );

  // erasure locator and Forney syndromes
  logic                             ers_bm_valid_q;
  logic         [Par-1:0][GF_M-1:0] ers_bm_forney_q;
  logic         [  Par:0][GF_M-1:0] ers_bm_gamma_q;
  crs_ers_ctx_t                     ers_bm_ctx_q;
  // the erasures travel in the context as well
  /* verilator lint_off UNUSEDSIGNAL */
  crs_ers_t                         ers_out_ers_q;
  /* verilator lint_on UNUSEDSIGNAL */

  crs_erasure #(
      .GF_M          (GF_M),
      .GF_POLY       (GF_POLY),
      .PAR           (Par),
      .STAGES        (ErsStages),
      .ITER_PER_STAGE(ErsIters),
      .CTX_W         ($bits(crs_ers_ctx_t))
  ) u_rx_erasure (
      .clk         (clk),
      .rst_n       (dp_rst_n),
      .in_valid    (queue_ers_valid_q),
      .in_syn      (queue_ers_syn_q),
      .in_ers      (queue_ers_in_q),
      .in_ctx      (queue_ers_ctx_q),
      .out_valid_q (ers_bm_valid_q),
      .out_forney_q(ers_bm_forney_q),
      .out_gamma_q (ers_bm_gamma_q),
      .out_ers_q   (ers_out_ers_q),
      .out_ctx_q   (ers_bm_ctx_q)
  );

  // error locator, with Gamma and T carried along for the evaluator
  typedef struct packed {
    logic [Par:0][GF_M-1:0]   gamma;
    logic [Par-1:0][GF_M-1:0] forney;
    crs_ers_ctx_t             ers;
  } bm_ctx_t;

  typedef struct packed {
    logic [Par:0][GF_M-1:0] gamma;
    crs_ers_ctx_t           ers;
  } keq_ctx_t;

  bm_ctx_t                       ers_bm_solver_ctx;
  logic                          bm_keq_valid_q;
  logic    [  T_MAX:0][GF_M-1:0] bm_keq_lambda_q;
  // the solver's own evaluator serves the Chase lanes only
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [T_MAX-1:0][GF_M-1:0] bm_keq_omega_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [  T_W-1:0]           bm_keq_len_q;
  bm_ctx_t                       bm_keq_ctx_q;

  assign ers_bm_solver_ctx = '{
          gamma: ers_bm_gamma_q,
          forney: ers_bm_forney_q,
          ers: ers_bm_ctx_q
      };

  crs_bm #(
      .GF_M          (GF_M),
      .GF_POLY       (GF_POLY),
      .PAR           (Par),
      .STAGES        (BmStages),
      .ITER_PER_STAGE(BmIters),
      .CTX_W         ($bits(bm_ctx_t))
  ) u_rx_bm (
      .clk         (clk),
      .rst_n       (dp_rst_n),
      .in_valid    (ers_bm_valid_q),
      .in_syn      (ers_bm_forney_q),
      .in_t        (ers_bm_ctx_q.hard.prof.t),
      .in_rho      (ers_bm_ctx_q.ers.rho),
      .in_ctx      (ers_bm_solver_ctx),
      .out_valid_q (bm_keq_valid_q),
      .out_lambda_q(bm_keq_lambda_q),
      .out_omega_q (bm_keq_omega_q),
      .out_len_q   (bm_keq_len_q),
      .out_ctx_q   (bm_keq_ctx_q)
  );

  // errata evaluator
  keq_ctx_t                     bm_keq_solver_ctx;
  logic                         keq_out_valid_q;
  logic     [Par-1:0][GF_M-1:0] keq_out_omega_q;
  logic     [T_MAX:0][GF_M-1:0] keq_out_lambda_q;
  logic     [T_W-1:0]           keq_out_len_q;
  keq_ctx_t                     keq_out_ctx_q;

  assign bm_keq_solver_ctx = '{gamma: bm_keq_ctx_q.gamma, ers: bm_keq_ctx_q.ers};

  crs_key_equation #(
      .GF_M       (GF_M),
      .GF_POLY    (GF_POLY),
      .PAR        (Par),
      .FOLD_CYCLES(CW_MIN_CYCLES),
      .CTX_W      ($bits(keq_ctx_t))
  ) u_rx_key_equation (
      .clk         (clk),
      .rst_n       (dp_rst_n),
      .in_valid    (bm_keq_valid_q),
      .in_lambda   (bm_keq_lambda_q),
      .in_len      (bm_keq_len_q),
      .in_forney   (bm_keq_ctx_q.forney),
      .in_t        (bm_keq_ctx_q.ers.hard.prof.t),
      .in_ctx      (bm_keq_solver_ctx),
      .out_valid_q (keq_out_valid_q),
      .out_omega_q (keq_out_omega_q),
      .out_lambda_q(keq_out_lambda_q),
      .out_len_q   (keq_out_len_q),
      .out_ctx_q   (keq_out_ctx_q)
  );

  // solver results to the root search, zero above 2 T_LIMIT
  logic                                 keq_chien_valid_q;
  logic         [    T_MAX:0][GF_M-1:0] keq_chien_lambda_q;
  logic         [    T_W-1:0]           keq_chien_len_q;
  logic         [PAR_MAX-1:0][GF_M-1:0] keq_chien_omega_q;
  logic         [  PAR_MAX:0][GF_M-1:0] keq_chien_gamma_q;
  crs_ers_ctx_t                         keq_chien_ctx_q;

  always_comb begin
    keq_chien_valid_q  = keq_out_valid_q;
    keq_chien_lambda_q = keq_out_lambda_q;
    keq_chien_len_q    = keq_out_len_q;
    keq_chien_omega_q  = '0;
    keq_chien_gamma_q  = '0;
    keq_chien_omega_q[Par-1:0] = keq_out_omega_q;
    keq_chien_gamma_q[Par:0]   = keq_out_ctx_q.gamma;
    keq_chien_ctx_q    = keq_out_ctx_q.ers;
  end

  // solver latency, as crs_bm sets it from its products a cycle
  function automatic int unsigned bm_latency();
    int unsigned omega_len;
    int unsigned slots;
    int unsigned cycles;
    omega_len = Par / 2;
    slots = BmStages * BmIters;
    for (int unsigned terms = 1; terms < omega_len; terms++) begin
      cycles = (omega_len + terms - 1) / terms;
      if (cycles <= BmIters && slots + cycles + 1 <= BM_LATENCY_MAX) return slots + cycles + 1;
    end
    return slots + 2;
  endfunction

  // longest block that a commit accepts (I n at most 64 W), rows from its start row to its
  // end row
  localparam int unsigned BlockSymsMax = (ILV_LIMIT * N_MAX < 64 * BEAT_SYMS) ?
      ILV_LIMIT * N_MAX : 64 * BEAT_SYMS;
  localparam int unsigned BlockEndRow = (BlockSymsMax + BEAT_SYMS - 1) / BEAT_SYMS + CW_GAP_MAX;

  // A set of syndromes leaves CW_MIN_CYCLES after the one before, so the sets of a
  // block can follow those of a deeper block and lag its end row by the whole depth. The
  // erasure queue, the erasure unit and the evaluator follow at fixed latencies, the erasure
  // unit's as crs_erasure sets it from its exponentiator of four bits a cycle.
  localparam int unsigned ErsLatency = (N_W + 3) / 4 + ErsStages * ErsIters;
  localparam int unsigned SolverLag = SYN_LATENCY + CW_MIN_CYCLES * (ILV_LIMIT - 1) +
      ErsQueueDelay + 1 + ErsLatency + bm_latency() + KEY_EQ_LATENCY;

  // start values reach the head of the root search 8 cycles after the solver result
  localparam int unsigned ChienHeadLag = 8;

  // replayed end row to the queue write of the block's last codeword: the row stages,
  // the roots of up to ILV_LIMIT codewords ahead, the inverter and the landing, then
  // one write every other cycle
  localparam int unsigned ChienWriteLag = GF_M + 8 +
      (ILV_LIMIT * T_LIMIT + CHIEN_PICKS - 1) / CHIEN_PICKS + 2 * ILV_LIMIT;

  // codewords that hold a tag at a block's start: those of blocks that ended within the
  // write lag, and the block itself
  localparam int unsigned ChienTagsMin = 2 * ILV_LIMIT + (ChienWriteLag - 1) / CW_MIN_CYCLES;

  if (BlockEndRow + SolverLag + ChienHeadLag > CHIEN_REPLAY) begin : g_replay_limit_check
    $error(
        "crs_rsfec_top: CHIEN_REPLAY must cover the span of a block of ILV_LIMIT codewords of N_MAX symbols plus the solver latency (%0d rows needed)",
        BlockEndRow + SolverLag + ChienHeadLag
    );
  end

  if (CHIEN_TAGS < ChienTagsMin) begin : g_tags_limit_check
    $error(
        "crs_rsfec_top: CHIEN_TAGS must cover the codewords in flight from a block start to its last queue write (%0d needed)",
        ChienTagsMin
    );
  end

  // root search and error values
  logic                   chien_queue_wr_valid_q;
  logic      [QIDX_W-1:0] chien_queue_wr_entry_q;
  crs_desc_t              chien_queue_wr_desc_q;

  crs_chien_forney #(
      .GF_M          (GF_M),
      .BEAT_SYMS     (BEAT_SYMS),
      .N_MAX         (N_MAX),
      .GF_POLY       (GF_POLY),
      .FCR           (FCR),
      .T_LIMIT       (T_LIMIT),
      .REPLAY_LATENCY(CHIEN_REPLAY),
      .TAGS          (CHIEN_TAGS),
      .PICKS         (CHIEN_PICKS)
  ) u_rx_chien_forney (
      .clk                   (clk),
      .rst_n                 (dp_rst_n),
      .front_chien_marks_q   (front_rx_marks_q),
      .keq_chien_valid_q     (keq_chien_valid_q),
      .keq_chien_lambda_q    (keq_chien_lambda_q),
      .keq_chien_len_q       (keq_chien_len_q),
      .keq_chien_omega_q     (keq_chien_omega_q),
      .keq_chien_gamma_q     (keq_chien_gamma_q),
      .keq_chien_ctx_q       (keq_chien_ctx_q),
      .chien_queue_wr_valid_q(chien_queue_wr_valid_q),
      .chien_queue_wr_entry_q(chien_queue_wr_entry_q),
      .chien_queue_wr_desc_q (chien_queue_wr_desc_q)
  );

  // chase engine handshakes
  logic                                             chase_delay_rd_valid;
  logic          [ ROW_W-1:0]                       chase_delay_rd_row;
  logic                                             delay_chase_rd_ready_q;
  logic                                             delay_chase_rd_valid_q;
  logic          [       1:0][BEAT_SYMS*CONF_W-1:0] delay_chase_rd_conf_q;
  crs_row_side_t [       1:0]                       delay_chase_rd_side_q;
  logic                                             chase_queue_claim_valid_q;
  logic          [QIDX_W-1:0]                       chase_queue_claim_entry_q;
  logic                                             chase_queue_merge_valid_q;
  crs_merge_t                                       chase_queue_merge_q;

  // fixed delay line
  logic                                             delay_out_valid_q;
  logic          [ ROW_W-1:0]                       delay_out_row_q;
  crs_row_side_t                                    delay_out_side_q;
  logic          [ SymsW-1:0]                       delay_out_hard_q;

  crs_delay_buffer #(
      .GF_M     (GF_M),
      .BEAT_SYMS(BEAT_SYMS),
      .LATENCY  (DELAY_BUF_LATENCY)
  ) u_delay_buffer (
      .clk                   (clk),
      .rst_n                 (dp_rst_n),
      .front_delay_marks_q   (front_rx_marks_q),
      .front_delay_hard_q    (front_rx_hard_q),
      .front_delay_conf_q    (front_rx_conf_q),
      .delay_out_valid_q     (delay_out_valid_q),
      .delay_out_row_q       (delay_out_row_q),
      .delay_out_side_q      (delay_out_side_q),
      .delay_out_hard_q      (delay_out_hard_q),
      .chase_delay_rd_valid  (chase_delay_rd_valid),
      .chase_delay_rd_row    (chase_delay_rd_row),
      .delay_chase_rd_ready_q(delay_chase_rd_ready_q),
      .delay_chase_rd_valid_q(delay_chase_rd_valid_q),
      .delay_chase_rd_conf_q (delay_chase_rd_conf_q),
      .delay_chase_rd_side_q (delay_chase_rd_side_q)
  );

  // codeword descriptors
  logic       [QIDX_W-1:0]            out_queue_probe_entry;
  logic       [       1:0]            queue_out_probe_live;
  logic       [       1:0][ROW_W-1:0] queue_out_probe_start_row;
  logic       [       1:0][ILV_W-1:0] queue_out_probe_ilv;

  logic                               out_queue_fetch_valid;
  logic       [QIDX_W-1:0]            out_queue_fetch_entry;
  logic                               queue_out_fetch_valid_q;
  crs_desc_t                          queue_out_fetch_desc_q;
  logic                               queue_out_fetch_timeout_q;
  logic                               queue_soft_merge_ack_q;
  logic                               queue_soft_merge_drop_q;

  logic                               hdr_queue_claim_valid_q;
  logic       [QIDX_W-1:0]            hdr_queue_claim_entry_q;
  logic                               hdr_queue_merge_valid_q;
  crs_merge_t                         hdr_queue_merge_q;
  logic                               queue_hdr_merge_ack_q;
  logic                               queue_hdr_merge_drop_q;

  crs_soft_queue #(
      .CORR_LIMIT(CorrLimit)
  ) u_soft_queue (
      .clk                      (clk),
      .rst_n                    (dp_rst_n),
      .front_queue_marks_q      (front_rx_marks_q),
      .chien_queue_wr_valid_q   (chien_queue_wr_valid_q),
      .chien_queue_wr_entry_q   (chien_queue_wr_entry_q),
      .chien_queue_wr_desc_q    (chien_queue_wr_desc_q),
      .soft_queue_claim_valid_q (chase_queue_claim_valid_q),
      .soft_queue_claim_entry_q (chase_queue_claim_entry_q),
      .soft_queue_merge_valid_q (chase_queue_merge_valid_q),
      .soft_queue_merge_q       (chase_queue_merge_q),
      .queue_soft_merge_ack_q   (queue_soft_merge_ack_q),
      .queue_soft_merge_drop_q  (queue_soft_merge_drop_q),
      .hdr_queue_claim_valid_q  (hdr_queue_claim_valid_q),
      .hdr_queue_claim_entry_q  (hdr_queue_claim_entry_q),
      .hdr_queue_merge_valid_q  (hdr_queue_merge_valid_q),
      .hdr_queue_merge_q        (hdr_queue_merge_q),
      .queue_hdr_merge_ack_q    (queue_hdr_merge_ack_q),
      .queue_hdr_merge_drop_q   (queue_hdr_merge_drop_q),
      .out_queue_probe_entry    (out_queue_probe_entry),
      .queue_out_probe_live     (queue_out_probe_live),
      .queue_out_probe_start_row(queue_out_probe_start_row),
      .queue_out_probe_ilv      (queue_out_probe_ilv),
      .out_queue_fetch_valid    (out_queue_fetch_valid),
      .out_queue_fetch_entry    (out_queue_fetch_entry),
      .queue_out_fetch_valid_q  (queue_out_fetch_valid_q),
      .queue_out_fetch_desc_q   (queue_out_fetch_desc_q),
      .queue_out_fetch_timeout_q(queue_out_fetch_timeout_q)
  );

  // least-reliable symbols and chase engine
  logic                   lrs_chase_valid_q;
  crs_lrs_t [ETA_MAX-1:0] lrs_chase_list_q;
  crs_lrs_t [ETA_MAX-1:0] lrs_chase_clean_q;
  logic     [ QIDX_W-1:0] lrs_chase_entry_q;

  crs_lrs_select #(
      .GF_M(GF_M),
      .BEAT_SYMS(BEAT_SYMS),
      .ETA_MAX(ETA_MAX),
      .SLOTS(ILV_LIMIT)
  ) u_lrs_select (
      .clk(clk),
      .rst_n(dp_rst_n),
      .front_lrs_marks_q(front_rx_marks_q),
      .front_lrs_hard_q(front_rx_hard_q),
      .front_lrs_second_q(front_rx_second_q),
      .front_lrs_conf_q(front_rx_conf_q),
      .front_lrs_ers_q(front_rx_ers_q),
      .lrs_chase_valid_q(lrs_chase_valid_q),
      .lrs_chase_list_q(lrs_chase_list_q),
      .lrs_chase_clean_q(lrs_chase_clean_q),
      .lrs_chase_entry_q(lrs_chase_entry_q)
  );

  // Syndromes and lists wait from their block's end row, the lists from 6 cycles after it,
  // until the hard result.
  localparam int unsigned ChaseWaitMax = CHIEN_REPLAY + ChienWriteLag - SYN_LATENCY;
  localparam int unsigned ChaseQueueMin = ILV_LIMIT + (ChaseWaitMax - 1) / CW_MIN_CYCLES;
  localparam int unsigned ChaseBurst = 4;

  if (CHASE_QUEUE_DEPTH < ChaseQueueMin) begin : g_chase_queue_limit_check
    $error(
        "crs_rsfec_top: CHASE_QUEUE_DEPTH must hold the codewords that wait from their syndromes to their hard result (%0d needed)",
        ChaseQueueMin
    );
  end

  if (CHASE_CONTEXTS < ChaseBurst) begin : g_chase_contexts_limit_check
    $error(
        "crs_rsfec_top: CHASE_CONTEXTS must hold the four failing codewords of the Chase guarantee"
    );
  end

  crs_chase #(
      .GF_M(GF_M),
      .BEAT_SYMS(BEAT_SYMS),
      .N_MAX(N_MAX),
      .ETA_MAX(ETA_MAX),
      .GF_POLY(GF_POLY),
      .FCR(FCR),
      .LANES(CHASE_LANES),
      .PAR(Par),
      .FIFO_DEPTH(CHASE_QUEUE_DEPTH),
      .CONTEXTS(CHASE_CONTEXTS)
  ) u_chase (
      .clk(clk),
      .rst_n(dp_rst_n),
      .ers_chase_valid_q(ers_bm_valid_q),
      .ers_chase_forney_q(ers_bm_forney_q),
      .ers_chase_gamma_q(ers_bm_gamma_q),
      .ers_chase_ctx_q(ers_bm_ctx_q),
      .lrs_chase_valid_q(lrs_chase_valid_q),
      .lrs_chase_list_q(lrs_chase_list_q),
      .lrs_chase_clean_q(lrs_chase_clean_q),
      .lrs_chase_entry_q(lrs_chase_entry_q),
      .chien_chase_valid_q(chien_queue_wr_valid_q),
      .chien_chase_entry_q(chien_queue_wr_entry_q),
      .chien_chase_desc_q(chien_queue_wr_desc_q),
      .chase_delay_rd_valid(chase_delay_rd_valid),
      .chase_delay_rd_row(chase_delay_rd_row),
      .delay_chase_rd_ready_q(delay_chase_rd_ready_q),
      .delay_chase_rd_valid_q(delay_chase_rd_valid_q),
      .delay_chase_rd_conf_q(delay_chase_rd_conf_q),
      .delay_chase_rd_side_q(delay_chase_rd_side_q),
      .chase_queue_claim_valid_q(chase_queue_claim_valid_q),
      .chase_queue_claim_entry_q(chase_queue_claim_entry_q),
      .chase_queue_merge_valid_q(chase_queue_merge_valid_q),
      .chase_queue_merge_q(chase_queue_merge_q),
      .queue_chase_merge_ack_q(queue_soft_merge_ack_q),
      .queue_chase_merge_drop_q(queue_soft_merge_drop_q)
  );

  // header sequential decoder
  crs_hdr_dec #(
      .GF_M(GF_M),
      .BEAT_SYMS(BEAT_SYMS),
      .HDR_CONTEXTS(HDR_CONTEXTS),
      .HDR_ROWS(HDR_ROWS),
      .HDR_BITS(HDR_BITS)
  ) u_hdr_dec (
      .clk(clk),
      .rst_n(dp_rst_n),
      .rst_edge_n(dp_rst_edge_n),
      .front_hdr_marks_q(front_rx_marks_q),
      .front_hdr_hard_q(front_rx_hard_q),
      .front_hdr_bitconf_q(front_rx_bitconf_q),
      .regs_hdr_hbank_rows_q(regs_hdr_hbank_rows_q),
      .regs_hdr_hbank_desc_q(regs_hdr_hbank_desc_q),
      .hdr_queue_claim_valid_q(hdr_queue_claim_valid_q),
      .hdr_queue_claim_entry_q(hdr_queue_claim_entry_q),
      .hdr_queue_merge_valid_q(hdr_queue_merge_valid_q),
      .hdr_queue_merge_q(hdr_queue_merge_q),
      .queue_hdr_merge_ack_q(queue_hdr_merge_ack_q),
      .queue_hdr_merge_drop_q(queue_hdr_merge_drop_q),
      .hdr_regs_hbank_busy_q(hdr_regs_hbank_busy_q)
  );

  // output patch and status
  crs_rx_out #(
      .GF_M      (GF_M),
      .BEAT_SYMS (BEAT_SYMS),
      .CORR_LIMIT(CorrLimit)
  ) u_rx_out (
      .clk                      (clk),
      .rst_n                    (dp_rst_n),
      .rst_edge_n               (dp_rst_edge_n),
      .delay_out_valid_q        (delay_out_valid_q),
      .delay_out_row_q          (delay_out_row_q),
      .delay_out_side_q         (delay_out_side_q),
      .delay_out_hard_q         (delay_out_hard_q),
      .out_queue_probe_entry    (out_queue_probe_entry),
      .queue_out_probe_live     (queue_out_probe_live),
      .queue_out_probe_start_row(queue_out_probe_start_row),
      .queue_out_probe_ilv      (queue_out_probe_ilv),
      .out_queue_fetch_valid    (out_queue_fetch_valid),
      .out_queue_fetch_entry    (out_queue_fetch_entry),
      .queue_out_fetch_valid_q  (queue_out_fetch_valid_q),
      .queue_out_fetch_desc_q   (queue_out_fetch_desc_q),
      .queue_out_fetch_timeout_q(queue_out_fetch_timeout_q),
      .m_axis_rx_tvalid         (m_axis_rx_tvalid),
      .m_axis_rx_tdata          (m_axis_rx_tdata),
      .m_axis_rx_tuser          (m_axis_rx_tuser)
  );

  // transmit encoder
  crs_encoder #(
      .GF_M     (GF_M),
      .BEAT_SYMS(BEAT_SYMS),
      .N_MAX    (N_MAX),
      .GF_POLY  (GF_POLY),
      .FCR      (FCR),
      .PAR      (Par)
  ) u_encoder (
      .clk               (clk),
      .rst_n             (dp_rst_n),
      .rst_edge_n        (dp_rst_edge_n),
      .s_axis_tx_tvalid  (s_axis_tx_tvalid),
      .s_axis_tx_tready  (s_axis_tx_tready),
      .s_axis_tx_tdata   (s_axis_tx_tdata),
      .m_axis_tx_tvalid  (m_axis_tx_tvalid),
      .m_axis_tx_tready  (m_axis_tx_tready),
      .m_axis_tx_tdata   (m_axis_tx_tdata),
      .m_axis_tx_tuser   (m_axis_tx_tuser),
      .regs_enc_commit_q (regs_enc_commit_q),
      .regs_enc_prof_q   (regs_enc_prof_q),
      .enc_regs_cur_tag_q(enc_regs_cur_tag_q),
      .enc_regs_pend_q   (enc_regs_pend_q)
  );

endmodule
