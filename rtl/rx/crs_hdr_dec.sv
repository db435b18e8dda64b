module crs_hdr_dec
  import crs_pkg::*;
#(
    parameter  int unsigned GF_M         = 10,
    parameter  int unsigned BEAT_SYMS    = 48,
    parameter  int unsigned DEADLINE     = 990,
    parameter  int unsigned HDR_CONTEXTS = HDR_SEQ_MAX,
    parameter  int unsigned HDR_ROWS     = HDR_ROWS_MAX,
    parameter  int unsigned HDR_BITS     = HDR_BITS_MAX,
    localparam int unsigned SymsW        = BEAT_SYMS * GF_M
) (
    input logic clk,
    input logic rst_n,
    input logic rst_edge_n,

    input crs_marks_t                    front_hdr_marks_q,
    // verilator lint_off UNUSEDSIGNAL
    // a beat wider than the largest header leaves its top symbols out
    input logic       [       SymsW-1:0] front_hdr_hard_q,
    input logic       [SymsW*CONF_W-1:0] front_hdr_bitconf_q,
    // verilator lint_on UNUSEDSIGNAL

    input logic            [1:0][HDR_ROWS-1:0][HDR_BITS-1:0] regs_hdr_hbank_rows_q,
    input crs_hbank_desc_t [1:0]                             regs_hdr_hbank_desc_q,

    output logic                    hdr_queue_claim_valid_q,
    output logic       [QIDX_W-1:0] hdr_queue_claim_entry_q,
    output logic                    hdr_queue_merge_valid_q,
    output crs_merge_t              hdr_queue_merge_q,
    // verilator lint_off UNUSEDSIGNAL
    // a dropped result needs no action, the queue reports the timeout
    input  logic                    queue_hdr_merge_ack_q,
    input  logic                    queue_hdr_merge_drop_q,
    // verilator lint_on UNUSEDSIGNAL

    output logic [1:0] hdr_regs_hbank_busy_q
);

  // widest symbol of a full-length header code that fits a row
  function automatic int unsigned fitted_m(input int unsigned bits);
    int unsigned widest = 0;
    for (int unsigned mm = 2; mm <= HDR_M_MAX; mm++) begin
      if (mm * ((1 << mm) - 1) <= bits) widest = mm;
    end
    return widest;
  endfunction

  localparam int unsigned MLimit = fitted_m(HDR_BITS);
  localparam int unsigned Syms = (1 << MLimit) - 1;
  localparam int unsigned Bits = HDR_BITS;
  localparam int unsigned Beats = (Bits + SymsW - 1) / SymsW;
  localparam int unsigned BeatW = (Beats > 1) ? $clog2(Beats + 1) : 1;
  localparam int unsigned AgeW = $clog2(DEADLINE + 1);
  // search end to merge: result stages, the state change and the merge register
  localparam int unsigned ResultCycles = 8;
  localparam logic [AgeW-1:0] AbandonAge = AgeW'(DEADLINE - ResultCycles);

  if (HDR_CONTEXTS < 1 || HDR_CONTEXTS > HDR_SEQ_MAX || HDR_ROWS < 1 || HDR_ROWS > HDR_ROWS_MAX ||
      HDR_BITS > HDR_BITS_MAX || MLimit == 0) begin : g_check
    $error("crs_hdr_dec: unsupported parameters");
  end

  typedef enum logic [2:0] {
    HDR_IDLE,
    HDR_CHECK,
    HDR_RANK,
    HDR_LOAD,
    HDR_SEARCH,
    HDR_RESULT
  } hdr_state_e;

  // capture of the header rows
  // verilator lint_off UNUSEDSIGNAL
  // only the header start, end and abort fields are used
  crs_marks_t                         marks;
  // verilator lint_on UNUSEDSIGNAL
  logic                               start_row;
  logic                               next_row;
  logic                               end_row;
  logic                               capturing_q;
  logic       [BeatW-1:0]             beat_q;
  logic       [ Bits-1:0]             cap_hard_q;
  logic       [ Bits-1:0][CONF_W-1:0] cap_conf_q;

  assign marks = front_hdr_marks_q;
  assign start_row = marks.valid && marks.sop && (marks.sop_kind == KIND_HEADER);
  assign next_row = capturing_q && marks.valid && !start_row;
  assign end_row = marks.eop && (marks.eop_kind == KIND_HEADER) && !marks.eop_overrun;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capturing_q <= 1'b0;
      beat_q      <= '0;
    end else begin
      if (start_row) begin
        capturing_q <= 1'b1;
        beat_q      <= BeatW'(1);
      end else if (next_row && (beat_q < BeatW'(Beats))) begin
        beat_q <= beat_q + 1'b1;
      end
      if (marks.eop && (marks.eop_kind == KIND_HEADER)) begin
        capturing_q <= 1'b0;
      end
      if (marks.abort && (marks.abort_kind == KIND_HEADER) && !start_row) begin
        capturing_q <= 1'b0;
      end
    end
  end

  // a header fills Beats rows, the last one partly
  for (genvar beat = 0; beat < Beats; beat++) begin : g_cap
    localparam int unsigned Low = beat * SymsW;
    localparam int unsigned Width = (Bits - Low < SymsW) ? Bits - Low : SymsW;

    always_ff @(posedge clk) begin
      if ((start_row && (beat == 0)) || (next_row && (beat_q == BeatW'(beat)))) begin
        cap_hard_q[Low+:Width] <= front_hdr_hard_q[Width-1:0];
        cap_conf_q[Low+:Width] <= front_hdr_bitconf_q[Width*CONF_W-1:0];
      end
    end
  end

  // claim every header entry, decode it when idle
  hdr_state_e                state_q;
  logic                      end_q;
  logic                      end_bank_q;
  crs_profile_t              end_prof_q;
  logic         [QIDX_W-1:0] end_entry_q;
  logic                      take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_q                   <= 1'b0;
      hdr_queue_claim_valid_q <= 1'b0;
      hdr_queue_claim_entry_q <= '0;
    end else begin
      end_q                   <= end_row;
      hdr_queue_claim_valid_q <= end_row;
      if (end_row) begin
        hdr_queue_claim_entry_q <= marks.eop_entry;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (end_row) begin
      end_bank_q  <= marks.eop_prof.hbank == HBANK_1;
      end_prof_q  <= marks.eop_prof;
      end_entry_q <= marks.eop_entry;
    end
  end

  assign take = end_q && (state_q == HDR_IDLE);

  // header in flight
  logic                                     bank_q;
  logic                                     bank_sel;
  crs_profile_t                             prof_q;
  logic            [  QIDX_W-1:0]           entry_q;
  // verilator lint_off UNUSEDSIGNAL
  // the framing and check fields are used at the take only
  crs_hbank_desc_t                          desc_q;
  // verilator lint_on UNUSEDSIGNAL
  crs_hbank_desc_t                          take_desc;
  logic            [HDR_ROWS-1:0]           parity_mask_q;
  logic            [HDR_ROWS-1:0][Bits-1:0] h_rows;
  logic            [    AgeW-1:0]           age_q;

  assign bank_sel  = (state_q == HDR_IDLE) ? end_bank_q : bank_q;
  assign h_rows    = regs_hdr_hbank_rows_q[bank_sel];
  assign take_desc = regs_hdr_hbank_desc_q[end_bank_q];

  always_ff @(posedge clk) begin
    if (take) begin
      bank_q        <= end_bank_q;
      prof_q        <= end_prof_q;
      entry_q       <= end_entry_q;
      desc_q        <= take_desc;
      parity_mask_q <= ~({HDR_ROWS{1'b1}} << take_desc.parity_bits);
    end
  end

  // check against H
  logic                                       codeword;
  logic [Syms-1:0][   MLimit-1:0]             sym_hard;
  logic [Syms-1:0][   MLimit-1:0][CONF_W-1:0] sym_conf;
  logic [Syms-1:0][HDR_SUM_W-1:0]             sym_sum;

  crs_hdr_check #(
      .ROWS   (HDR_ROWS),
      .BITS   (Bits),
      .M_LIMIT(MLimit)
  ) u_check (
      .clk        (clk),
      .start      (take),
      .word_hard  (cap_hard_q),
      .word_conf  (cap_conf_q),
      .h_rows     (h_rows),
      .word_bits  (take_desc.word_bits),
      .parity_bits(take_desc.parity_bits),
      .m          (take_desc.m),
      .codeword_q (codeword),
      .sym_hard_q (sym_hard),
      .sym_conf_q (sym_conf),
      .sym_sum_q  (sym_sum)
  );

  // ranking
  logic                                   rank_start;
  logic                                   rank_done;
  logic [HDR_CONTEXTS-1:0][  HDR_M_W-1:0] rank_square;
  logic [HDR_CONTEXTS-1:0][  HDR_N_W-1:0] rank_shift;
  // verilator lint_off UNUSEDSIGNAL
  // kept for the checker and the testbench
  logic [HDR_CONTEXTS-1:0][HDR_IBC_W-1:0] rank_ibc;
  // verilator lint_on UNUSEDSIGNAL

  assign rank_start = (state_q == HDR_CHECK) && !codeword;

  crs_hdr_rank #(
      .CONTEXTS(HDR_CONTEXTS),
      .M_LIMIT (MLimit)
  ) u_rank (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (rank_start),
      .sym_sum      (sym_sum),
      .n            (desc_q.n),
      .k            (desc_q.k),
      .m            (desc_q.m),
      .mode         (desc_q.mode),
      .seqs         (desc_q.seqs),
      .done_q       (rank_done),
      .rank_square_q(rank_square),
      .rank_shift_q (rank_shift),
      .rank_ibc_q   (rank_ibc)
  );

  // permuted words into the contexts
  logic                                               load_start;
  logic                                               load_done;
  logic                                               load_valid;
  logic                                               load_parity;
  logic [HDR_CONTEXTS-1:0][HDR_M_MAX-1:0]             load_hard;
  logic [HDR_CONTEXTS-1:0][HDR_M_MAX-1:0][CONF_W-1:0] load_conf;

  assign load_start = (state_q == HDR_RANK) && rank_done;

  crs_hdr_perm #(
      .CONTEXTS(HDR_CONTEXTS),
      .M_LIMIT (MLimit)
  ) u_perm (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (load_start),
      .sym_hard     (sym_hard),
      .sym_conf     (sym_conf),
      .n            (desc_q.n),
      .k            (desc_q.k),
      .m            (desc_q.m),
      .rank_square  (rank_square),
      .rank_shift   (rank_shift),
      .load_valid_q (load_valid),
      .load_parity_q(load_parity),
      .load_hard_q  (load_hard),
      .load_conf_q  (load_conf),
      .done_q       (load_done)
  );

  // sequential search
  logic                                      search_start;
  logic                                      search_end;
  logic                                      abandon;
  logic [HDR_CONTEXTS-1:0]                   ctx_valid;
  logic [HDR_CONTEXTS-1:0]                   ctx_found;
  logic [HDR_CONTEXTS-1:0][HDR_METRIC_W-1:0] ctx_best;
  logic [HDR_CONTEXTS-1:0][        Bits-1:0] ctx_taken;
  logic [HDR_CONTEXTS-1:0][    HDR_ROWS-1:0] ctx_state;
  logic [HDR_CONTEXTS-1:0][    HDR_ROWS-1:0] ctx_parity_hard;
  // verilator lint_off UNUSEDSIGNAL
  // counts for the checker and the testbench
  logic [HDR_CONTEXTS-1:0][ HDR_LIMIT_W-1:0] ctx_ext;
  logic [HDR_CONTEXTS-1:0][  HDR_STEP_W-1:0] ctx_steps;
  logic [ HDR_GRANT_W-1:0]                   granted;
  logic [  HDR_STEP_W-1:0]                   search_cycles;
  // verilator lint_on UNUSEDSIGNAL

  assign search_start = (state_q == HDR_LOAD) && load_done;
  assign abandon = (state_q != HDR_IDLE) && (state_q != HDR_RESULT) && (age_q >= AbandonAge);

  crs_hdr_search #(
      .CONTEXTS(HDR_CONTEXTS),
      .ROWS    (HDR_ROWS),
      .BITS    (Bits)
  ) u_search (
      .clk          (clk),
      .rst_n        (rst_n),
      .info_bits    (desc_q.info_bits),
      .parity_mask  (parity_mask_q),
      .m            (desc_q.m),
      .metric       (desc_q.metric),
      .delta_t      (desc_q.delta_t),
      .bias         (desc_q.bias),
      .limit        (desc_q.limit[HDR_CONTEXTS-1:0]),
      .step_limit   (desc_q.step_limit),
      .seqs         (desc_q.seqs),
      .h_rows       (h_rows),
      .load_valid   (load_valid),
      .load_parity  (load_parity),
      .load_hard    (load_hard),
      .load_conf    (load_conf),
      .start        (search_start),
      .abandon      (abandon),
      .end_q        (search_end),
      .valid_q      (ctx_valid),
      .found_q      (ctx_found),
      .best_q       (ctx_best),
      .best_taken_q (ctx_taken),
      .best_state_q (ctx_state),
      .parity_hard_q(ctx_parity_hard),
      .ext_q        (ctx_ext),
      .steps_q      (ctx_steps),
      .granted_q    (granted),
      .cycles_q     (search_cycles)
  );

  // result
  logic                 result_go;
  logic                 result_done;
  logic                 result_fail;
  logic                 result_lowconf;
  logic [    CNT_W-1:0] result_corr_cnt;
  logic [     Bits-1:0] result_mask;
  // verilator lint_off UNUSEDSIGNAL
  // for the testbench
  logic [HDR_SEQ_W-1:0] result_winner;
  // verilator lint_on UNUSEDSIGNAL

  assign result_go = (state_q == HDR_SEARCH) && search_end;

  crs_hdr_result #(
      .CONTEXTS(HDR_CONTEXTS),
      .ROWS    (HDR_ROWS),
      .BITS    (Bits),
      .M_LIMIT (MLimit)
  ) u_result (
      .clk        (clk),
      .rst_n      (rst_n),
      .go         (result_go),
      .valid      (ctx_valid),
      .found      (ctx_found),
      .best       (ctx_best),
      .best_taken (ctx_taken),
      .best_state (ctx_state),
      .parity_hard(ctx_parity_hard),
      .rank_square(rank_square),
      .rank_shift (rank_shift),
      .info_bits  (desc_q.info_bits),
      .parity_mask(parity_mask_q),
      .n          (desc_q.n),
      .m          (desc_q.m),
      .done_q     (result_done),
      .fail_q     (result_fail),
      .lowconf_q  (result_lowconf),
      .corr_cnt_q (result_corr_cnt),
      .mask_q     (result_mask),
      .winner_q   (result_winner)
  );

  // sequencing and deadline
  logic received;
  logic merge_d;

  assign received = (state_q == HDR_CHECK) && codeword;
  assign merge_d  = received || ((state_q == HDR_RESULT) && result_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= HDR_IDLE;
      age_q   <= '0;
    end else begin
      if (take) begin
        age_q <= AgeW'(1);
      end else if ((state_q != HDR_IDLE) && (age_q != '1)) begin
        age_q <= age_q + 1'b1;
      end
      if (abandon) begin
        state_q <= HDR_IDLE;
      end else begin
        case (state_q)
          HDR_IDLE:   if (take) state_q <= HDR_CHECK;
          HDR_CHECK:  state_q <= codeword ? HDR_IDLE : HDR_RANK;
          HDR_RANK:   if (rank_done) state_q <= HDR_LOAD;
          HDR_LOAD:   if (load_done) state_q <= HDR_SEARCH;
          HDR_SEARCH: if (search_end) state_q <= HDR_RESULT;
          HDR_RESULT: if (result_done) state_q <= HDR_IDLE;
          default:    state_q <= HDR_IDLE;
        endcase
      end
    end
  end

  // queue result
  crs_hdr_desc_t merge_desc;

  always_comb begin
    merge_desc      = '0;
    merge_desc.prof = prof_q;
    if (!received) begin
      merge_desc.fail     = result_fail;
      merge_desc.lowconf  = result_lowconf;
      merge_desc.corr_cnt = result_corr_cnt;
      merge_desc.mask     = HDR_BITS_MAX'(result_mask);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_queue_merge_valid_q <= 1'b0;
    end else begin
      hdr_queue_merge_valid_q <= merge_d;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_d) begin
      hdr_queue_merge_q <= '{entry: entry_q, desc: crs_desc_t'(merge_desc)};
    end
  end

  // banks in use, from the header end until the result leaves
  logic [1:0] busy_d;

  always_comb begin
    busy_d = '0;
    if (end_row) begin
      busy_d[marks.eop_prof.hbank==HBANK_1] = 1'b1;
    end
    if (end_q) begin
      busy_d[end_bank_q] = 1'b1;
    end
    if (state_q != HDR_IDLE) begin
      busy_d[bank_q] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_edge_n) begin
    if (!rst_edge_n) begin
      hdr_regs_hbank_busy_q <= '0;
    end else begin
      hdr_regs_hbank_busy_q <= busy_d;
    end
  end

endmodule
