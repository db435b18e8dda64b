module crs_regs
  import crs_pkg::*;
#(
    parameter int unsigned BEAT_SYMS = 48,
    parameter int unsigned N_MAX = 1023,
    parameter int unsigned ETA_MAX = 5,
    parameter int unsigned GF_M = 10,
    parameter int unsigned HDR_ROWS = HDR_ROWS_MAX,
    parameter int unsigned HDR_BITS = HDR_BITS_MAX,
    parameter int unsigned HDR_SEQS = HDR_SEQ_MAX,
    parameter int unsigned T_LIMIT = T_MAX,
    parameter int unsigned ILV_LIMIT = ILV_MAX,
    parameter crs_profile_t RESET_PROFILE = '{
        ers_max: '0,
        ilv: '0,
        tag: '0,
        hbank: HBANK_NONE,
        soft_en: 1'b0,
        eta: '0,
        t: T_W'(15),
        k: N_W'(514),
        n: N_W'(544)
    }
) (
    input logic clk,
    input logic rst_n,
    input logic rst_edge_n,
    input logic dp_rst_edge_n,

    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // protection is ignored by this slave
    input  logic [           2:0] apb_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    output logic               regs_front_commit_q,
    output crs_profile_t       regs_front_prof_q,
    output logic         [1:0] regs_front_hbank_valid_q,
    output logic               regs_enc_commit_q,
    output crs_profile_t       regs_enc_prof_q,

    output logic            [1:0][  HDR_ROWS-1:0][HDR_BITS-1:0] regs_hdr_hbank_rows_q,
    output crs_hbank_desc_t [1:0]                               regs_hdr_hbank_desc_q,
    output logic            [1:0][HDR_SYMS_W-1:0]               regs_front_hbank_syms_q,
    input  logic            [1:0]                               front_regs_hbank_use_q,
    input  logic            [1:0]                               hdr_regs_hbank_busy_q,

    input logic [TAG_W-1:0] front_regs_cur_tag_q,
    input logic             front_regs_pend_q,
    input logic [TAG_W-1:0] enc_regs_cur_tag_q,
    input logic             enc_regs_pend_q,

    input logic          out_regs_evt_valid_q,
    // verilator lint_off UNUSEDSIGNAL
    // start marks, indices, tags and lowconf do not feed any counter
    input crs_rx_tuser_t out_regs_evt_q,
    // verilator lint_on UNUSEDSIGNAL

    output logic irq
);

  // register map
  localparam logic [APB_ADDR_W-1:0] AddrId = 14'h000;
  localparam logic [APB_ADDR_W-1:0] AddrBuild = 14'h004;
  localparam logic [APB_ADDR_W-1:0] AddrLimits = 14'h008;
  localparam logic [APB_ADDR_W-1:0] AddrProfNk = 14'h010;
  localparam logic [APB_ADDR_W-1:0] AddrProfCtl = 14'h014;
  localparam logic [APB_ADDR_W-1:0] AddrCommit = 14'h018;
  localparam logic [APB_ADDR_W-1:0] AddrStatus = 14'h01C;
  localparam logic [APB_ADDR_W-1:0] AddrIrqStatus = 14'h020;
  localparam logic [APB_ADDR_W-1:0] AddrIrqEnable = 14'h024;
  localparam logic [APB_ADDR_W-1:0] AddrCntCw = 14'h030;
  localparam logic [APB_ADDR_W-1:0] AddrCntCorr = 14'h034;
  localparam logic [APB_ADDR_W-1:0] AddrCntRescue = 14'h038;
  localparam logic [APB_ADDR_W-1:0] AddrCntTimeout = 14'h03C;
  localparam logic [APB_ADDR_W-1:0] AddrCntFail = 14'h040;
  localparam logic [APB_ADDR_W-1:0] AddrCntFraming = 14'h044;
  localparam logic [APB_ADDR_W-1:0] AddrCntOverrun = 14'h048;
  localparam logic [APB_ADDR_W-1:0] AddrCntClear = 14'h04C;
  localparam logic [APB_ADDR_W-1:0] AddrCntErs = 14'h050;
  localparam logic [APB_ADDR_W-1:0] AddrCntErsDrop = 14'h054;

  localparam logic [15:0] IdMagic = 16'hC5EC;
  localparam logic [1:0] ReadyWait = 2'd3;
  localparam int unsigned NMin = CW_MIN_CYCLES * BEAT_SYMS;
  localparam int unsigned BlockMax = 64 * BEAT_SYMS;
  localparam logic [ILV_W-1:0] IlvBad = ILV_W'(3);

  if (T_LIMIT < 1 || T_LIMIT > T_MAX || ILV_LIMIT < 1 || ILV_LIMIT > ILV_MAX ||
      (ILV_LIMIT & (ILV_LIMIT - 1)) != 0) begin : g_limit_check
    $error("crs_regs: unsupported T_LIMIT or ILV_LIMIT");
  end

  // reset profile against the commit rules
  localparam int unsigned ResetN = int'(RESET_PROFILE.n);
  localparam int unsigned ResetK = int'(RESET_PROFILE.k);
  localparam int unsigned ResetT = int'(RESET_PROFILE.t);
  localparam int unsigned ResetEta = int'(RESET_PROFILE.eta);
  localparam int unsigned ResetDepth = 1 << RESET_PROFILE.ilv;
  localparam int unsigned ResetErsMax = int'(RESET_PROFILE.ers_max);

  if (ResetN < NMin) begin : g_reset_n_min
    $error("crs_regs: reset profile n is below 11*BEAT_SYMS");
  end

  if (ResetN > N_MAX) begin : g_reset_n_max
    $error("crs_regs: reset profile n is above N_MAX");
  end

  if (ResetK > ResetN || (ResetN - ResetK) % 2 != 0) begin : g_reset_parity_even
    $error("crs_regs: reset profile n - k is not even");
  end else if (ResetN - ResetK != 2 * ResetT) begin : g_reset_parity_t
    $error("crs_regs: reset profile t is not (n - k)/2");
  end

  if (ResetT < 1 || ResetT > T_LIMIT) begin : g_reset_t
    $error("crs_regs: reset profile t is outside 1 to T_LIMIT");
  end

  if (ResetEta > ETA_MAX) begin : g_reset_eta
    $error("crs_regs: reset profile eta is above ETA_MAX");
  end

  if (ResetErsMax > 2 * ResetT) begin : g_reset_ers
    $error("crs_regs: reset profile ers_max is above 2t");
  end

  if (RESET_PROFILE.ilv == IlvBad) begin : g_reset_ilv
    $error("crs_regs: reset profile I is not 1, 2 or 4");
  end else begin : g_reset_depth
    if (ResetDepth > ILV_LIMIT) begin : g_limit
      $error("crs_regs: reset profile I is above ILV_LIMIT");
    end

    if (ResetDepth * ResetN > BlockMax) begin : g_block
      $error("crs_regs: reset profile I*n is above 64*BEAT_SYMS");
    end
  end

  if (RESET_PROFILE.hbank != HBANK_NONE) begin : g_reset_hbank
    $error("crs_regs: reset profile names an H bank");
  end

  // counters, in address order
  localparam int unsigned CntCw = 0;
  localparam int unsigned CntCorr = 1;
  localparam int unsigned CntRescue = 2;
  localparam int unsigned CntTimeout = 3;
  localparam int unsigned CntFail = 4;
  localparam int unsigned CntFraming = 5;
  localparam int unsigned CntOverrun = 6;
  localparam int unsigned CntErs = 7;
  localparam int unsigned CntErsDrop = 8;
  localparam int unsigned CntNum = 9;
  // clear bit 7 would name CNT_CLEAR itself and is reserved
  localparam int unsigned CntLow = 7;
  localparam int unsigned CountW = APB_DATA_W;
  localparam int unsigned IncW = CNT_W + SLOT_W;

  // interrupt status bits
  localparam int unsigned IrqFail = 0;
  localparam int unsigned IrqTimeout = 1;
  localparam int unsigned IrqFraming = 2;
  localparam int unsigned IrqOverrun = 3;
  localparam int unsigned IrqMarker = 4;
  localparam int unsigned IrqNum = 5;

  // register layouts
  typedef struct packed {
    logic [15:0] magic;
    logic [7:0]  sym_bits;
    logic [7:0]  beat_syms;
  } id_reg_t;

  typedef struct packed {
    logic [4:0] pad_top;
    logic [2:0] ers_runs;
    logic [1:0] pad_par;
    logic [5:0] par_max;
    logic       pad_eta;
    logic [2:0] eta_max;
    logic [1:0] pad_n;
    logic [9:0] n_max;
  } build_reg_t;

  typedef struct packed {
    logic [8:0] hdr_bits;
    logic [1:0] pad_rows;
    logic [4:0] hdr_rows;
    logic [2:0] pad_contexts;
    logic [4:0] hdr_contexts;
    logic [4:0] pad_ilv;
    logic [2:0] ilv_limit;
  } limits_reg_t;

  typedef struct packed {
    logic [ERS_MAX_W-1:0] ers_max;
    logic [N_W-1:0]       k;
    logic [15-N_W:0]      pad_n;
    logic [N_W-1:0]       n;
  } prof_nk_reg_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [1:0]       pad_ilv;
    logic [ILV_W-1:0] ilv;
    logic [1:0]       pad_hbank;
    logic [1:0]       hbank;
    logic [2:0]       pad_soft;
    logic             soft_en;
    logic             pad_eta;
    logic [ETA_W-1:0] eta;
    logic [7-T_W:0]   pad_t;
    logic [T_W-1:0]   t;
  } prof_ctl_reg_t;

  typedef struct packed {
    logic [29:0] pad;
    logic        tx;
    logic        rx;
  } commit_reg_t;

  typedef struct packed {
    logic [11:0]      pad;
    logic [1:0]       bank_valid;
    logic             tx_pend;
    logic             rx_pend;
    logic [TAG_W-1:0] tx_tag;
    logic [TAG_W-1:0] rx_tag;
  } status_reg_t;

  typedef struct packed {
    logic [APB_DATA_W-IrqNum-1:0] pad;
    logic [IrqNum-1:0]            bits;
  } irq_reg_t;

  typedef struct packed {
    logic [APB_DATA_W-CntNum-2:0] pad;
    logic [CntNum-CntLow-1:0]     clear_ers;
    logic                         pad_self;
    logic [CntLow-1:0]            clear_low;
  } clear_reg_t;

  function automatic logic [APB_DATA_W-1:0] byte_merge(input logic [APB_DATA_W-1:0] old_word,
                                                       input logic [APB_DATA_W-1:0] new_word,
                                                       input logic [APB_DATA_W-1:0] mask);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

  // profile rules other than the bank
  // verilator lint_off CMPCONST
  // verilator lint_off UNUSEDSIGNAL
  // the n <= N_MAX, t <= T_LIMIT and I <= ILV_LIMIT rules are always met at their
  // largest values, and the tag, soft enable and bank are free
  function automatic logic prof_fields_ok(input crs_profile_t prof);
    logic [    N_W:0] parity;
    logic [BLK_W-1:0] block;
    logic [ILV_MAX:0] depth;
    parity = {1'b0, prof.n} - {1'b0, prof.k};
    block  = BLK_W'(prof.n) << prof.ilv;
    depth  = ilv_depth(prof.ilv);
    return (prof.t != '0) && (prof.t <= T_W'(T_LIMIT)) && (parity == (N_W + 1)'({prof.t, 1'b0}))
        && (prof.n >= N_W'(NMin)) && (prof.n <= N_W'(N_MAX)) && (prof.eta <= ETA_W'(ETA_MAX))
        && (prof.ilv != IlvBad) && (depth <= (ILV_MAX + 1)'(ILV_LIMIT))
        && (block <= BLK_W'(BlockMax)) && (prof.ers_max <= ERS_MAX_W'({prof.t, 1'b0}));
  endfunction
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on CMPCONST

  logic                                       apb_pready_q;
  logic          [           1:0]             ready_wait_q;
  logic                                       apb_access;
  logic                                       bank_access;
  logic          [           1:0]             hbank_hold;
  logic                                       apb_wr;
  logic          [APB_DATA_W-1:0]             apb_wr_mask;
  logic          [APB_DATA_W-1:0]             rd_data;
  logic                                       addr_mapped;

  logic                                       wr_prof_nk;
  logic                                       wr_prof_ctl;
  logic                                       wr_commit;
  logic                                       wr_irq_status;
  logic                                       wr_irq_enable;
  logic                                       wr_cnt_clear;

  crs_profile_t                               shadow_q;
  crs_profile_t                               shadow_d;
  logic                                       shadow_en;
  logic                                       shadow_ok_q;
  prof_nk_reg_t                               prof_nk_rd;
  prof_ctl_reg_t                              prof_ctl_rd;

  logic                                       hbank_ok;
  logic                                       commit_req;
  logic                                       commit_refused;
  logic                                       front_load;
  logic                                       enc_load;
  logic                                       boot_done_q;
  logic                                       front_pulse_d;
  logic                                       enc_pulse_d;

  logic                                       evt_eop;
  logic          [    CntNum-1:0]             cnt_clear;
  logic          [    CntNum-1:0]             cnt_en;
  logic          [    CntNum-1:0]             cnt_hit;
  logic          [    CntNum-1:0][  IncW-1:0] cnt_inc;
  logic          [    CntNum-1:0][  IncW-1:0] cnt_inc_q;
  logic          [    CntNum-1:0]             cnt_pend_q;
  logic          [    CntNum-1:0][CountW-1:0] cnt_now;
  logic          [    CntNum-1:0][CountW-1:0] cnt_d;
  logic          [    CntNum-1:0][CountW-1:0] cnt_q;

  logic          [    IrqNum-1:0]             irq_set;
  logic          [    IrqNum-1:0]             irq_clear;
  logic          [    IrqNum-1:0]             irq_status_q;
  logic          [    IrqNum-1:0]             irq_status_d;
  logic                                       irq_status_en;
  logic          [    IrqNum-1:0]             irq_enable_q;
  logic          [    IrqNum-1:0]             irq_enable_d;
  logic                                       irq_q;

  id_reg_t                                    id_rd;
  build_reg_t                                 build_rd;
  limits_reg_t                                limits_rd;
  status_reg_t                                status_rd;

  // verilator lint_off UNUSEDSIGNAL
  // reserved bits of the write data are dropped
  prof_nk_reg_t                               prof_nk_wr;
  prof_ctl_reg_t                              prof_ctl_wr;
  commit_reg_t                                commit_wr;
  irq_reg_t                                   irq_wr;
  irq_reg_t                                   irq_enable_wr;
  clear_reg_t                                 clear_wr;
  // verilator lint_on UNUSEDSIGNAL

  // ready after reset
  // Transfers are held off for four cycles after the release. The first edge
  // also releases rst_edge_n, the second sends the reset profile to both
  // datapaths, and the two after it let their pending flags reach STATUS, so
  // the first access already reads the handoff.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_wait_q <= '0;
      apb_pready_q <= 1'b0;
    end else if (!apb_pready_q) begin
      ready_wait_q <= ready_wait_q + 2'd1;
      apb_pready_q <= (ready_wait_q == ReadyWait);
    end
  end

  // a bank control write waits for the bank check, see crs_hbank
  assign apb_pready = apb_pready_q && (hbank_hold == '0);
  assign apb_access = apb_psel && apb_penable && apb_pready;
  assign bank_access = apb_psel && apb_penable && apb_pready_q;
  assign apb_wr = apb_access && apb_pwrite;

  always_comb begin
    for (int unsigned lane = 0; lane < APB_DATA_W / 8; lane++) begin
      apb_wr_mask[8*lane+:8] = {8{apb_pstrb[lane]}};
    end
  end

  // write decode
  assign wr_prof_nk = apb_wr && (apb_paddr == AddrProfNk);
  assign wr_prof_ctl = apb_wr && (apb_paddr == AddrProfCtl);
  assign wr_commit = apb_wr && (apb_paddr == AddrCommit);
  assign wr_irq_status = apb_wr && (apb_paddr == AddrIrqStatus);
  assign wr_irq_enable = apb_wr && (apb_paddr == AddrIrqEnable);
  assign wr_cnt_clear = apb_wr && (apb_paddr == AddrCntClear);

  // shadow profile
  assign prof_nk_rd = '{ers_max: shadow_q.ers_max, k: shadow_q.k, pad_n: '0, n: shadow_q.n};
  assign prof_ctl_rd = '{
          tag: shadow_q.tag,
          pad_ilv: '0,
          ilv: shadow_q.ilv,
          pad_hbank: '0,
          hbank: shadow_q.hbank,
          pad_soft: '0,
          soft_en: shadow_q.soft_en,
          pad_eta: 1'b0,
          eta: shadow_q.eta,
          pad_t: '0,
          t: shadow_q.t
      };
  assign prof_nk_wr = prof_nk_reg_t'(byte_merge(prof_nk_rd, apb_pwdata, apb_wr_mask));
  assign prof_ctl_wr = prof_ctl_reg_t'(byte_merge(prof_ctl_rd, apb_pwdata, apb_wr_mask));

  always_comb begin
    shadow_d = shadow_q;
    if (wr_prof_nk) begin
      shadow_d.n = prof_nk_wr.n;
      shadow_d.k = prof_nk_wr.k;
      shadow_d.ers_max = prof_nk_wr.ers_max;
    end
    if (wr_prof_ctl) begin
      shadow_d.ilv = prof_ctl_wr.ilv;
      shadow_d.tag = prof_ctl_wr.tag;
      shadow_d.hbank = crs_hbank_e'(prof_ctl_wr.hbank);
      shadow_d.soft_en = prof_ctl_wr.soft_en;
      shadow_d.eta = prof_ctl_wr.eta;
      shadow_d.t = prof_ctl_wr.t;
    end
  end

  assign shadow_en = wr_prof_nk || wr_prof_ctl;

  // The field rules are checked as the shadow is written, so a commit only
  // looks up one flop. The bank rule stays at the commit because bank valid
  // bits can change after the shadow write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= RESET_PROFILE;
      shadow_ok_q <= prof_fields_ok(RESET_PROFILE);
    end else if (shadow_en) begin
      shadow_q <= shadow_d;
      shadow_ok_q <= prof_fields_ok(shadow_d);
    end
  end

  // header banks
  // A bank is in use while the receive side's committed, current or pending profile
  // names it, or while a header search holds it.
  localparam logic [1:0] WindowBank0 = 2'd1;
  localparam logic [1:0] WindowBank1 = 2'd2;

  logic [1:0]                 hbank_sel;
  logic [1:0]                 hbank_in_use;
  logic [1:0][APB_DATA_W-1:0] hbank_rdata;
  logic [1:0]                 hbank_mapped;
  logic [1:0]                 hbank_refused;

  // Bank selects skip the wait of a control write, so the row write enables
  // stay clear of PREADY. Each bank holds its own control write back.
  assign hbank_sel[0] = bank_access && (apb_paddr[13:12] == WindowBank0);
  assign hbank_sel[1] = bank_access && (apb_paddr[13:12] == WindowBank1);

  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      hbank_in_use[bank] = front_regs_hbank_use_q[bank] || hdr_regs_hbank_busy_q[bank] ||
          (regs_front_prof_q.hbank == crs_hbank_e'(bank + 1));
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_hbank
    crs_hbank #(
        .GF_M    (GF_M),
        .HDR_ROWS(HDR_ROWS),
        .HDR_BITS(HDR_BITS),
        .HDR_SEQS(HDR_SEQS)
    ) u_hbank (
        .clk          (clk),
        .rst_edge_n   (rst_edge_n),
        .hbank_sel    (hbank_sel[bank]),
        .hbank_wr     (apb_pwrite),
        .hbank_offset (apb_paddr[11:0]),
        .hbank_wdata  (apb_pwdata),
        .hbank_wmask  (apb_wr_mask),
        .hbank_in_use (hbank_in_use[bank]),
        .hbank_rdata  (hbank_rdata[bank]),
        .hbank_mapped (hbank_mapped[bank]),
        .hbank_refused(hbank_refused[bank]),
        .hbank_hold   (hbank_hold[bank]),
        .hbank_valid_q(regs_front_hbank_valid_q[bank]),
        .hbank_rows_q (regs_hdr_hbank_rows_q[bank]),
        .hbank_desc_q (regs_hdr_hbank_desc_q[bank])
    );

    assign regs_front_hbank_syms_q[bank] = regs_hdr_hbank_desc_q[bank].syms;
  end

  // commit

  always_comb begin
    case (shadow_q.hbank)
      HBANK_NONE: hbank_ok = 1'b1;
      HBANK_0: hbank_ok = regs_front_hbank_valid_q[0];
      HBANK_1: hbank_ok = regs_front_hbank_valid_q[1];
      default: hbank_ok = 1'b0;
    endcase
  end

  assign commit_wr = commit_reg_t'(apb_pwdata & apb_wr_mask);
  assign commit_req = wr_commit && (commit_wr.rx || commit_wr.tx);
  assign commit_refused = commit_req && !(shadow_ok_q && hbank_ok);
  assign front_load = commit_req && !commit_refused && commit_wr.rx;
  assign enc_load = commit_req && !commit_refused && commit_wr.tx;

  // datapath-side flops, reset on an edge
  // The first cycle out of reset sends one pulse to each direction, so both
  // datapaths adopt the reset profile at their next boundary.
  always_ff @(posedge clk or negedge rst_edge_n) begin
    if (!rst_edge_n) begin
      boot_done_q <= 1'b0;
    end else if (!boot_done_q) begin
      boot_done_q <= 1'b1;
    end
  end

  assign front_pulse_d = front_load || !boot_done_q;
  assign enc_pulse_d   = enc_load || !boot_done_q;

  always_ff @(posedge clk or negedge rst_edge_n) begin
    if (!rst_edge_n) begin
      regs_front_commit_q <= 1'b0;
    end else if (front_pulse_d || regs_front_commit_q) begin
      regs_front_commit_q <= front_pulse_d;
    end
  end

  always_ff @(posedge clk or negedge rst_edge_n) begin
    if (!rst_edge_n) begin
      regs_enc_commit_q <= 1'b0;
    end else if (enc_pulse_d || regs_enc_commit_q) begin
      regs_enc_commit_q <= enc_pulse_d;
    end
  end

  always_ff @(posedge clk or negedge rst_edge_n) begin
    if (!rst_edge_n) begin
      regs_front_prof_q <= RESET_PROFILE;
    end else if (front_load) begin
      regs_front_prof_q <= shadow_q;
    end
  end

  always_ff @(posedge clk or negedge rst_edge_n) begin
    if (!rst_edge_n) begin
      regs_enc_prof_q <= RESET_PROFILE;
    end else if (enc_load) begin
      regs_enc_prof_q <= shadow_q;
    end
  end

  // STATUS while the datapaths are in rst_n
  // The datapaths' status copies are cleared by dp_rst_edge_n and load again at
  // the first edge after its release, where status_live_q sets. Until then STATUS
  // shows the last committed tag of each direction with nothing pending. The tags
  // pass one (receive) or two (transmit) flops, as a commit takes that much
  // longer to reach the datapath copies.
  logic                        status_live_q;
  logic [TAG_W-1:0]            front_tag_q;
  logic [      1:0][TAG_W-1:0] enc_tag_q;

  always_ff @(posedge clk or negedge dp_rst_edge_n) begin
    if (!dp_rst_edge_n) begin
      status_live_q <= 1'b0;
    end else if (!status_live_q) begin
      status_live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_edge_n) begin
    if (!rst_edge_n) begin
      front_tag_q <= RESET_PROFILE.tag;
      enc_tag_q   <= {2{RESET_PROFILE.tag}};
    end else begin
      front_tag_q <= regs_front_prof_q.tag;
      enc_tag_q   <= {enc_tag_q[0], regs_enc_prof_q.tag};
    end
  end

  // codeword status of the event beat
  // Codeword 0 of a block reports in the base fields, the others in their slots.
  crs_slot_status_t [ILV_MAX-1:0]            evt_cw;
  logic             [ILV_MAX-1:0]            evt_live;
  logic             [ILV_MAX-1:0][CNT_W-1:0] evt_corr;
  logic             [ILV_MAX-1:0]            evt_rescued;
  logic             [ILV_MAX-1:0]            evt_timeout;
  logic             [ILV_MAX-1:0]            evt_uncorr;
  logic             [ILV_MAX-1:0]            evt_ers_used;
  logic             [ILV_MAX-1:0]            evt_ers_drop;
  logic                                      evt_payload;

  assign evt_eop = out_regs_evt_valid_q && out_regs_evt_q.eop;
  assign evt_payload = out_regs_evt_q.eop_kind == KIND_PAYLOAD;

  always_comb begin
    evt_cw[0] = '{
        lowconf: out_regs_evt_q.lowconf,
        timeout: out_regs_evt_q.timeout,
        rescued: out_regs_evt_q.rescued,
        uncorr: out_regs_evt_q.uncorr,
        corr_cnt: out_regs_evt_q.corr_cnt
    };
    for (int unsigned slot = 1; slot < ILV_MAX; slot++) begin
      evt_cw[slot] = out_regs_evt_q.eop_slot[slot-1];
    end
    for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
      evt_live[slot] = evt_eop && ((ILV_MAX + 1)'(slot) < ilv_depth(out_regs_evt_q.eop_ilv));
      evt_corr[slot] = (evt_live[slot] && (out_regs_evt_q.eop_kind == KIND_PAYLOAD) &&
                        !evt_cw[slot].uncorr) ? evt_cw[slot].corr_cnt : '0;
      evt_rescued[slot] = evt_live[slot] && evt_cw[slot].rescued;
      evt_timeout[slot] = evt_live[slot] && evt_cw[slot].timeout;
      evt_uncorr[slot] = evt_live[slot] && evt_cw[slot].uncorr;
      evt_ers_used[slot] = evt_live[slot] && evt_payload && out_regs_evt_q.eop_ers[slot].used;
      evt_ers_drop[slot] = evt_live[slot] && evt_payload && out_regs_evt_q.eop_ers[slot].drop;
    end
  end

  // counter increments, up to ILV_MAX codewords a beat
  function automatic logic [IncW-1:0] flag_count(input logic [ILV_MAX-1:0] flags);
    logic [IncW-1:0] count;
    count = '0;
    for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
      count = count + IncW'(flags[slot]);
    end
    return count;
  endfunction

  // The enables come from the flags rather than from the sums, to keep the adders off them.
  always_comb begin
    cnt_hit = '0;
    cnt_hit[CntCw] = evt_eop;
    for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
      cnt_hit[CntCorr] = cnt_hit[CntCorr] || (evt_corr[slot] != '0);
    end
    cnt_hit[CntRescue] = |evt_rescued;
    cnt_hit[CntTimeout] = |evt_timeout;
    cnt_hit[CntFail] = |evt_uncorr;
    cnt_hit[CntFraming] = out_regs_evt_valid_q && (out_regs_evt_q.abort || out_regs_evt_q.rej);
    cnt_hit[CntOverrun] = evt_eop && out_regs_evt_q.overrun;
    cnt_hit[CntErs] = |evt_ers_used;
    cnt_hit[CntErsDrop] = |evt_ers_drop;
  end

  always_comb begin
    cnt_inc = '0;
    cnt_inc[CntCw] = evt_eop ? IncW'(ilv_depth(out_regs_evt_q.eop_ilv)) : '0;
    cnt_inc[CntCorr] = (IncW'(evt_corr[0]) + IncW'(evt_corr[1])) +
        (IncW'(evt_corr[2]) + IncW'(evt_corr[3]));
    cnt_inc[CntRescue] = flag_count(evt_rescued);
    cnt_inc[CntTimeout] = flag_count(evt_timeout);
    cnt_inc[CntFail] = flag_count(evt_uncorr);
    if (out_regs_evt_valid_q && out_regs_evt_q.abort) begin
      cnt_inc[CntFraming] = IncW'(ilv_depth(out_regs_evt_q.abort_ilv));
    end
    cnt_inc[CntFraming] = cnt_inc[CntFraming] + IncW'(out_regs_evt_valid_q && out_regs_evt_q.rej);
    cnt_inc[CntOverrun] = IncW'(evt_eop && out_regs_evt_q.overrun);
    cnt_inc[CntErs] = flag_count(evt_ers_used);
    cnt_inc[CntErsDrop] = flag_count(evt_ers_drop);
  end

  assign clear_wr  = clear_reg_t'(apb_pwdata & apb_wr_mask);
  assign cnt_clear = wr_cnt_clear ? {clear_wr.clear_ers, clear_wr.clear_low} : '0;

  // saturating counters
  // The increments of a beat are registered and added a cycle later, because the
  // sum of four corrected counts and the 32-bit add did not fit after the input
  // delay. Reads see the counter plus its pending increment and a clear drops
  // that increment, so every event shows at the ports in the same cycle as before.
  for (genvar cnt = 0; cnt < CntNum; cnt++) begin : g_cnt
    logic [CountW:0] sum;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cnt_inc_q[cnt]  <= '0;
        cnt_pend_q[cnt] <= 1'b0;
      end else if (cnt_hit[cnt] || cnt_pend_q[cnt]) begin
        cnt_inc_q[cnt]  <= cnt_inc[cnt];
        cnt_pend_q[cnt] <= cnt_hit[cnt];
      end
    end

    assign sum = {1'b0, cnt_q[cnt]} + (CountW + 1)'(cnt_inc_q[cnt]);
    assign cnt_now[cnt] = sum[CountW] ? '1 : sum[CountW-1:0];
    assign cnt_en[cnt] = cnt_clear[cnt] || cnt_pend_q[cnt];
    assign cnt_d[cnt] = cnt_clear[cnt] ? '0 : cnt_now[cnt];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cnt_q[cnt] <= '0;
      end else if (cnt_en[cnt]) begin
        cnt_q[cnt] <= cnt_d[cnt];
      end
    end
  end

  // interrupt status and enable
  assign irq_set[IrqFail] = |evt_uncorr;
  assign irq_set[IrqTimeout] = |evt_timeout;
  assign irq_set[IrqFraming] = cnt_hit[CntFraming];
  assign irq_set[IrqOverrun] = cnt_hit[CntOverrun];
  assign irq_set[IrqMarker] = out_regs_evt_valid_q && out_regs_evt_q.mark_err;

  assign irq_wr = irq_reg_t'(apb_pwdata & apb_wr_mask);
  assign irq_clear = wr_irq_status ? irq_wr.bits : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
  assign irq_status_en = (irq_set != '0) || (irq_clear != '0);
  assign irq_enable_wr = irq_reg_t'(byte_merge(APB_DATA_W'(irq_enable_q), apb_pwdata, apb_wr_mask));
  assign irq_enable_d = wr_irq_enable ? irq_enable_wr.bits : irq_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (irq_status_en) begin
      irq_status_q <= irq_status_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (wr_irq_enable) begin
      irq_enable_q <= irq_enable_d;
    end
  end

  // irq follows the registers in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else if (irq_status_en || wr_irq_enable) begin
      irq_q <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq = irq_q;

  // read data
  assign id_rd = '{magic: IdMagic, sym_bits: 8'(GF_M), beat_syms: 8'(BEAT_SYMS)};
  assign build_rd = '{
          pad_top: '0,
          ers_runs: 3'(ERS_RUNS),
          pad_par: '0,
          par_max: 6'(2 * T_LIMIT),
          pad_eta: 1'b0,
          eta_max: 3'(ETA_MAX),
          pad_n: '0,
          n_max: 10'(N_MAX)
      };
  assign limits_rd = '{
          hdr_bits: 9'(HDR_BITS),
          pad_rows: '0,
          hdr_rows: 5'(HDR_ROWS),
          pad_contexts: '0,
          hdr_contexts: 5'(HDR_SEQS),
          pad_ilv: '0,
          ilv_limit: 3'(ILV_LIMIT)
      };
  assign status_rd = '{
          pad: '0,
          bank_valid: regs_front_hbank_valid_q,
          tx_pend: status_live_q && enc_regs_pend_q,
          rx_pend: status_live_q && front_regs_pend_q,
          tx_tag: status_live_q ? enc_regs_cur_tag_q : enc_tag_q[1],
          rx_tag: status_live_q ? front_regs_cur_tag_q : front_tag_q
      };

  always_comb begin
    rd_data = '0;
    addr_mapped = 1'b1;
    case (apb_paddr)
      AddrId: rd_data = id_rd;
      AddrBuild: rd_data = build_rd;
      AddrLimits: rd_data = limits_rd;
      AddrProfNk: rd_data = prof_nk_rd;
      AddrProfCtl: rd_data = prof_ctl_rd;
      AddrCommit: rd_data = '0;
      AddrStatus: rd_data = status_rd;
      AddrIrqStatus: rd_data = APB_DATA_W'(irq_status_q);
      AddrIrqEnable: rd_data = APB_DATA_W'(irq_enable_q);
      AddrCntCw: rd_data = cnt_now[CntCw];
      AddrCntCorr: rd_data = cnt_now[CntCorr];
      AddrCntRescue: rd_data = cnt_now[CntRescue];
      AddrCntTimeout: rd_data = cnt_now[CntTimeout];
      AddrCntFail: rd_data = cnt_now[CntFail];
      AddrCntFraming: rd_data = cnt_now[CntFraming];
      AddrCntOverrun: rd_data = cnt_now[CntOverrun];
      AddrCntClear: rd_data = '0;
      AddrCntErs: rd_data = cnt_now[CntErs];
      AddrCntErsDrop: rd_data = cnt_now[CntErsDrop];
      default: begin
        if (hbank_sel[0] || hbank_sel[1]) begin
          rd_data     = hbank_sel[1] ? hbank_rdata[1] : hbank_rdata[0];
          addr_mapped = hbank_sel[1] ? hbank_mapped[1] : hbank_mapped[0];
        end else begin
          addr_mapped = 1'b0;
        end
      end
    endcase
  end

  assign apb_prdata  = rd_data;
  assign apb_pslverr = apb_access && (!addr_mapped || commit_refused || (hbank_refused != '0));

endmodule
