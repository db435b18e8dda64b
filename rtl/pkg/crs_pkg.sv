package crs_pkg;

  // widths shared by both builds
  localparam int unsigned SYM_W_MAX = 10;
  localparam int unsigned N_W = 10;
  localparam int unsigned T_MAX = 16;
  localparam int unsigned PAR_MAX = 32;
  localparam int unsigned T_W = 5;
  localparam int unsigned ETA_W = 3;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned IDX_W = 6;
  localparam int unsigned ROW_W = 10;
  localparam int unsigned CONF_W = 2;
  localparam int unsigned REL_W = 3;
  localparam int unsigned CNT_W = 9;

  // symbol interleaving, depth I = 2**ilv
  localparam int unsigned ILV_W = 2;
  localparam int unsigned ILV_MAX = 4;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned BLK_W = 12;

  // framing and timing
  localparam int unsigned DELAY_CYCLES = 1024;
  localparam int unsigned CW_MIN_CYCLES = 11;
  localparam int unsigned CW_GAP_MAX = 8;
  localparam int unsigned HARD_LATENCY = 216;
  localparam int unsigned SYN_LATENCY = 6;
  localparam int unsigned BM_LATENCY_MAX = 44;

  // register stages of each receive unit, input to output inclusive
  localparam int unsigned FRONT_LATENCY = 4;
  localparam int unsigned OUT_LATENCY = 8;
  localparam int unsigned DELAY_BUF_LATENCY = DELAY_CYCLES - FRONT_LATENCY - OUT_LATENCY;
  localparam int unsigned FETCH_LATENCY = 3;

  // soft queue
  localparam int unsigned QUEUE_DEPTH = 256;
  localparam int unsigned QIDX_W = 8;
  localparam int unsigned ETA_MAX_ALL = 5;
  // a codeword with erasures can need 2t corrections plus its flips
  localparam int unsigned CORR_MAX = PAR_MAX + ETA_MAX_ALL;
  localparam int unsigned CORR_CNT_W = 6;
  localparam int unsigned DESC_W = 1024;

  // header codes
  localparam int unsigned HDR_ROWS_MAX = 24;
  localparam int unsigned HDR_BITS_MAX = 384;
  localparam int unsigned HDR_SEQ_MAX = 16;
  localparam int unsigned HDR_EXT_LIMIT = 4096;
  localparam int unsigned HDR_M_MAX = 6;
  localparam int unsigned HDR_N_MAX = 63;
  localparam int unsigned HDR_M_W = 3;
  localparam int unsigned HDR_N_W = 6;
  localparam int unsigned HDR_BIT_W = 9;
  localparam int unsigned HDR_PAR_W = 5;
  localparam int unsigned HDR_SEQ_W = 5;
  localparam int unsigned HDR_LIMIT_W = 9;
  localparam int unsigned HDR_STEP_W = 10;
  localparam int unsigned HDR_STEP_MAX = 760;
  localparam int unsigned HDR_ENTRY_W = 8;
  localparam int unsigned HDR_BIAS_W = 16;
  localparam int unsigned HDR_DT_W = 7;
  localparam int unsigned HDR_SYMS_W = 6;
  localparam int unsigned HDR_METRIC_W = 18;
  localparam int unsigned HDR_IBC_W = 11;
  localparam int unsigned HDR_GRANT_W = 13;
  localparam int unsigned HDR_SUM_W = 5;

  // register block
  localparam int unsigned APB_ADDR_W = 14;
  localparam int unsigned APB_DATA_W = 32;

  typedef enum logic {
    KIND_PAYLOAD = 1'b0,
    KIND_HEADER  = 1'b1
  } crs_kind_e;

  typedef enum logic [1:0] {
    HBANK_NONE = 2'd0,
    HBANK_0    = 2'd1,
    HBANK_1    = 2'd2
  } crs_hbank_e;

  localparam int unsigned ERS_MAX_W = 6;

  // ilv sits above tag and ers_max above ilv, so that a profile with I = 1 and no erasures
  // keeps its value
  typedef struct packed {
    logic [ERS_MAX_W-1:0] ers_max;
    logic [ILV_W-1:0]     ilv;
    logic [TAG_W-1:0]     tag;
    crs_hbank_e           hbank;
    logic                 soft_en;
    logic [ETA_W-1:0]     eta;
    logic [T_W-1:0]       t;
    logic [N_W-1:0]       k;
    logic [N_W-1:0]       n;
  } crs_profile_t;

  // per-beat framing marks from the front end to every receive unit
  typedef struct packed {
    logic              mark_err;
    logic [ROW_W-1:0]  row;
    logic              valid;
    logic              sop;
    logic              rej;
    logic [IDX_W-1:0]  sop_idx;
    crs_kind_e         sop_kind;
    crs_profile_t      sop_prof;
    logic              eop;
    logic [IDX_W-1:0]  eop_idx;
    crs_kind_e         eop_kind;
    logic              eop_overrun;
    logic [QIDX_W-1:0] eop_entry;
    logic [ROW_W-1:0]  eop_start_row;
    crs_profile_t      eop_prof;
    logic              abort;
    crs_kind_e         abort_kind;
    logic [TAG_W-1:0]  abort_tag;
  } crs_marks_t;

  // delay-buffer sideband, one per row
  typedef struct packed {
    logic             mark_err;
    logic             valid;
    logic             sop;
    logic             rej;
    logic [IDX_W-1:0] sop_idx;
    crs_kind_e        sop_kind;
    logic [TAG_W-1:0] sop_tag;
    logic [ILV_W-1:0] sop_ilv;
    logic             eop;
    logic [IDX_W-1:0] eop_idx;
    logic             eop_overrun;
    logic             abort;
  } crs_row_side_t;

  localparam int unsigned ROW_SIDE_W = $bits(crs_row_side_t);
  localparam int unsigned ROW_SIDE_SLOT_W = 32;

  // context carried with a payload codeword through the hard path
  // entry and slot of one codeword of a block, entry counting from the block's first
  typedef struct packed {
    crs_profile_t      prof;
    logic [SLOT_W-1:0] slot;
    logic [QIDX_W-1:0] entry;
    logic [ROW_W-1:0]  start_row;
  } crs_hard_ctx_t;

  typedef struct packed {
    logic [N_W-1:0]       offset;
    logic [SYM_W_MAX-1:0] value;
  } crs_corr_t;

  // erasures of a payload codeword, counts valid only when the erasures are used
  localparam int unsigned ERS_RUNS = 4;
  localparam int unsigned ERS_CNT_W = 6;

  // consecutive erased symbols from an offset in the codeword's own symbols, unused when empty
  typedef struct packed {
    logic [N_W-1:0]       start;
    logic [ERS_CNT_W-1:0] len;
  } crs_ers_run_t;

  typedef struct packed {
    logic [ERS_CNT_W-1:0]        rho;
    crs_ers_run_t [ERS_RUNS-1:0] runs;
  } crs_ers_t;

  // what the erasure unit takes beside the syndromes
  typedef struct packed {
    logic [N_W-1:0] n;
    logic [T_W-1:0] t;
    logic           used;
    crs_ers_t       ers;
  } crs_ers_in_t;

  // outcome of the use rule of a payload codeword's erasures
  typedef struct packed {
    logic drop;
    logic used;
  } crs_ers_flags_t;

  // context of a payload codeword from the erasure queue on: the hard-path context, the use
  // rule's outcome and the erasures, which are zero unless used
  typedef struct packed {
    crs_hard_ctx_t  hard;
    crs_ers_flags_t flags;
    crs_ers_t       ers;
  } crs_ers_ctx_t;

  // soft-queue descriptor word, only symbols that change listed in corr
  typedef struct packed {
    crs_profile_t             prof;
    logic                     fail;
    logic                     rescued;
    logic                     lowconf;
    crs_ers_flags_t           ers;
    logic [CORR_CNT_W-1:0]    ncorr;
    crs_corr_t [CORR_MAX-1:0] corr;
  } crs_desc_t;

  localparam int unsigned DESC_USED_W = $bits(crs_desc_t);

  typedef enum logic [1:0] {
    HDR_MODE_CYCLIC   = 2'd0,
    HDR_MODE_SQUARING = 2'd1,
    HDR_MODE_HYBRID   = 2'd2
  } crs_hdr_mode_e;

  // settings of a valid H bank, with the values derived from them
  typedef struct packed {
    logic [HDR_SEQ_MAX-1:0][HDR_LIMIT_W-1:0] limit;
    logic [7:0][HDR_ENTRY_W-1:0]             metric;
    logic [HDR_STEP_W-1:0]                   step_limit;
    logic [HDR_BIAS_W-1:0]                   bias;
    logic [HDR_DT_W-1:0]                     delta_t;
    logic [HDR_SEQ_W-1:0]                    seqs;
    crs_hdr_mode_e                           mode;
    logic [HDR_N_W-1:0]                      k;
    logic [HDR_N_W-1:0]                      n;
    logic [HDR_M_W-1:0]                      m;
    logic [HDR_BIT_W-1:0]                    info_bits;
    logic [HDR_PAR_W-1:0]                    parity_bits;
    logic [HDR_BIT_W-1:0]                    word_bits;
    logic [HDR_SYMS_W-1:0]                   syms;
  } crs_hbank_desc_t;

  // header result, in the same queue word as crs_desc_t
  localparam int unsigned HDR_DESC_PAD_W = DESC_USED_W - $bits(
      crs_profile_t
  ) - 5 - CNT_W - HDR_BITS_MAX;

  typedef struct packed {
    crs_profile_t              prof;
    logic                      fail;
    logic                      rescued;
    logic                      lowconf;
    crs_ers_flags_t            ers;
    logic [HDR_DESC_PAD_W-1:0] pad;
    logic [CNT_W-1:0]          corr_cnt;
    logic [HDR_BITS_MAX-1:0]   mask;
  } crs_hdr_desc_t;

  // status of codewords 1 to I - 1 of a block, codeword 0 using the base fields
  typedef struct packed {
    logic             lowconf;
    logic             timeout;
    logic             rescued;
    logic             uncorr;
    logic [CNT_W-1:0] corr_cnt;
  } crs_slot_status_t;

  // receive output tuser, also the counter event
  typedef struct packed {
    logic                           mark_err;
    crs_ers_flags_t [ILV_MAX-1:0]   eop_ers;
    crs_slot_status_t [ILV_MAX-2:0] eop_slot;
    logic [ILV_W-1:0]               abort_ilv;
    logic [ILV_W-1:0]               eop_ilv;
    logic                           overrun;
    logic                           lowconf;
    logic                           timeout;
    logic                           rescued;
    logic                           uncorr;
    logic [CNT_W-1:0]               corr_cnt;
    logic [TAG_W-1:0]               eop_tag;
    crs_kind_e                      eop_kind;
    logic [IDX_W-1:0]               eop_idx;
    logic                           eop;
    logic [TAG_W-1:0]               abort_tag;
    crs_kind_e                      abort_kind;
    logic                           abort;
    logic [TAG_W-1:0]               sop_tag;
    crs_kind_e                      sop_kind;
    logic [IDX_W-1:0]               sop_idx;
    logic                           rej;
    logic                           sop;
    logic                           nodata;
  } crs_rx_tuser_t;

  // burst marks of s_axis_rx_tuser, above the start strobe fields
  typedef struct packed {
    logic [IDX_W-1:0] burst_end_idx;
    logic             burst_end;
    logic [IDX_W-1:0] burst_start_idx;
    logic             burst_start;
  } crs_burst_marks_t;

  localparam int unsigned BURST_MARKS_W = $bits(crs_burst_marks_t);
  typedef struct packed {
    crs_burst_marks_t burst;
    crs_kind_e        kind;
    logic [IDX_W-1:0] sop_idx;
    logic             sop;
  } crs_rx_in_tuser_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [IDX_W-1:0] sop_idx;
    logic             sop;
  } crs_tx_tuser_t;

  localparam int unsigned SLOT_STATUS_W = $bits(crs_slot_status_t);
  localparam int unsigned RX_IN_USER_W = $bits(crs_rx_in_tuser_t);
  localparam int unsigned RX_OUT_USER_W = $bits(crs_rx_tuser_t);
  localparam int unsigned TX_OUT_USER_W = $bits(crs_tx_tuser_t);

  // one least-reliable symbol of a payload codeword
  typedef struct packed {
    logic [N_W-1:0]       offset;
    logic [SYM_W_MAX-1:0] hard;
    logic [SYM_W_MAX-1:0] second;
    logic [CONF_W-1:0]    conf;
  } crs_lrs_t;

  // soft-engine result merged into a queue entry
  typedef struct packed {
    logic [QIDX_W-1:0] entry;
    crs_desc_t         desc;
  } crs_merge_t;

  // m-bit rotation of a header symbol or degree, bit q moving to q + amount mod m,
  // for amount below m
  function automatic logic [HDR_M_MAX-1:0] hdr_rotate(input logic [HDR_M_MAX-1:0] value,
                                                      input logic [HDR_M_W-1:0] amount,
                                                      input logic [HDR_M_W-1:0] m);
    logic [  HDR_M_MAX-1:0] mask;
    logic [2*HDR_M_MAX-1:0] wide;
    mask = HDR_M_MAX'((2 * HDR_M_MAX)'(1) << m) - 1'b1;
    wide = (2 * HDR_M_MAX)'(value & mask);
    wide = (wide << amount) | (wide >> (m - amount));
    return wide[HDR_M_MAX-1:0] & mask;
  endfunction

  // interleave depth I of a profile's ilv
  function automatic logic [ILV_MAX:0] ilv_depth(input logic [ILV_W-1:0] ilv);
    return (ILV_MAX + 1)'(1) << ilv;
  endfunction

  // rotation that undoes hdr_rotate by amount, for amount below m
  function automatic logic [HDR_M_W-1:0] hdr_unrotate(input logic [HDR_M_W-1:0] amount,
                                                      input logic [HDR_M_W-1:0] m);
    return (amount == '0) ? '0 : m - amount;
  endfunction

  // key-equation stage of errors-and-erasures decoding, stages at the default folding
  localparam int unsigned KEY_EQ_LATENCY = CW_MIN_CYCLES + 1;

  localparam int unsigned BURST_MARKS_LATENCY = 1;

  // Marked symbols of a payload codeword before the use rule. Rho, the run lengths and the run
  // count saturate one above what any profile can use.
  localparam int unsigned ERS_RHO_SAT = PAR_MAX + 1;
  localparam int unsigned ERS_RUN_CNT_W = $clog2(ERS_RUNS + 2);

  typedef struct packed {
    logic [QIDX_W-1:0]        entry;
    logic [ERS_RUN_CNT_W-1:0] run_cnt;
    crs_ers_t                 ers;
  } crs_ers_count_t;

  // failure rules that the errata-value unit decides for a codeword
  typedef struct packed {
    logic excess;
    logic root_erased;
    logic root_zero;
    logic slope_zero;
  } crs_errata_fail_t;

endpackage
