module crs_hbank
  import crs_pkg::*;
#(
    parameter int unsigned GF_M     = 10,
    parameter int unsigned HDR_ROWS = HDR_ROWS_MAX,
    parameter int unsigned HDR_BITS = HDR_BITS_MAX,
    parameter int unsigned HDR_SEQS = HDR_SEQ_MAX
) (
    input logic clk,
    input logic rst_edge_n,

    input logic                  hbank_sel,
    input logic                  hbank_wr,
    input logic [          11:0] hbank_offset,
    input logic [APB_DATA_W-1:0] hbank_wdata,
    input logic [APB_DATA_W-1:0] hbank_wmask,
    input logic                  hbank_in_use,

    output logic [APB_DATA_W-1:0] hbank_rdata,
    output logic                  hbank_mapped,
    output logic                  hbank_refused,
    output logic                  hbank_hold,

    output logic                                         hbank_valid_q,
    output logic            [HDR_ROWS-1:0][HDR_BITS-1:0] hbank_rows_q,
    output crs_hbank_desc_t                              hbank_desc_q
);

  localparam int unsigned Words = HDR_BITS / APB_DATA_W;
  localparam int unsigned LimitW = 13;
  localparam int unsigned SumW = LimitW + 4;
  localparam int unsigned FieldW = 12;
  localparam int unsigned BoundW = 24;
  localparam int unsigned SymsMax = (HDR_BITS_MAX + GF_M - 1) / GF_M;

  if (HDR_SEQS < 1 || HDR_SEQS > HDR_SEQ_MAX) begin : g_check
    $error("crs_hbank: unsupported parameters");
  end

  // descriptor word offsets
  localparam logic [11:0] OffCtrl = 12'h800;
  localparam logic [11:0] OffCode = 12'h804;
  localparam logic [11:0] OffSearch = 12'h808;
  localparam logic [11:0] OffSteps = 12'h80C;
  localparam logic [11:0] OffMetricLow = 12'h810;
  localparam logic [11:0] OffMetricHigh = 12'h814;
  localparam logic [11:0] OffLimit = 12'h840;

  typedef struct packed {
    logic [2:0] pad_basis;
    logic       basis;
    logic [1:0] pad_mode;
    logic [1:0] mode;
    logic [7:0] k;
    logic [7:0] n;
    logic [3:0] pad_m;
    logic [3:0] m;
  } code_reg_t;

  typedef struct packed {
    logic [HDR_BIAS_W-1:0] bias;
    logic                  pad_dt;
    logic [HDR_DT_W-1:0]   delta_t;
    logic [2:0]            pad_seqs;
    logic [4:0]            seqs;
  } search_reg_t;

  typedef struct packed {
    logic [21:0]           pad;
    logic [HDR_STEP_W-1:0] steps;
  } steps_reg_t;

  // address decode
  logic       is_row;
  logic       is_ctrl;
  logic       is_desc;
  logic       is_limit;
  logic [4:0] row_idx;
  logic [3:0] word_idx;
  logic [3:0] limit_idx;
  logic       desc_known;

  assign row_idx = hbank_offset[10:6];
  assign word_idx = hbank_offset[5:2];
  assign limit_idx = hbank_offset[5:2];
  assign is_row = !hbank_offset[11] && (hbank_offset[1:0] == '0) &&
      (row_idx < 5'(HDR_ROWS)) && (word_idx < 4'(Words));
  assign is_ctrl = hbank_offset == OffCtrl;
  assign is_limit = (hbank_offset[11:6] == OffLimit[11:6]) && (hbank_offset[1:0] == '0);
  assign desc_known = (hbank_offset == OffCode) || (hbank_offset == OffSearch) ||
      (hbank_offset == OffSteps) || (hbank_offset == OffMetricLow) ||
      (hbank_offset == OffMetricHigh);
  assign is_desc = desc_known || is_limit;
  assign hbank_mapped = is_row || is_ctrl || is_desc;

  // contents, kept through presetn
  logic        [   HDR_ROWS-1:0][      Words-1:0][APB_DATA_W-1:0] rows_q;
  code_reg_t                                                      code_q;
  search_reg_t                                                    search_q;
  steps_reg_t                                                     steps_q;
  logic        [            7:0][HDR_ENTRY_W-1:0]                 metric_q;
  logic        [   HDR_SEQS-1:0][     LimitW-1:0]                 limit_q;
  logic        [HDR_SEQ_MAX-1:0][     LimitW-1:0]                 limit_kept;

  logic                                                           content_wr;
  logic                                                           ctrl_wr;

  // row and descriptor writes look only at flops, never at the control word
  assign content_wr = hbank_sel && hbank_wr && (is_row || is_desc) && !hbank_in_use &&
      !hbank_valid_q;
  assign ctrl_wr = hbank_sel && hbank_wr && is_ctrl && !hbank_hold && !hbank_refused;

  function automatic logic [APB_DATA_W-1:0] merge_word(input logic [APB_DATA_W-1:0] old_word,
                                                       input logic [APB_DATA_W-1:0] new_word,
                                                       input logic [APB_DATA_W-1:0] mask);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

  always_ff @(posedge clk) begin
    if (content_wr && is_row) begin
      rows_q[row_idx][word_idx] <= merge_word(rows_q[row_idx][word_idx], hbank_wdata, hbank_wmask);
    end
  end

  always_ff @(posedge clk) begin
    if (content_wr) begin
      case (hbank_offset)
        OffCode: code_q <= code_reg_t'(merge_word(code_q, hbank_wdata, hbank_wmask));
        OffSearch: search_q <= search_reg_t'(merge_word(search_q, hbank_wdata, hbank_wmask));
        OffSteps: steps_q <= steps_reg_t'(merge_word(steps_q, hbank_wdata, hbank_wmask));
        OffMetricLow: metric_q[3:0] <= merge_word(metric_q[3:0], hbank_wdata, hbank_wmask);
        OffMetricHigh: metric_q[7:4] <= merge_word(metric_q[7:4], hbank_wdata, hbank_wmask);
        default: ;
      endcase
    end
  end

  // A bank built with fewer sequences has no limits above them. Their words
  // read as zero, and a write to one is checked as any descriptor write.
  for (genvar seq = 0; seq < HDR_SEQ_MAX; seq++) begin : g_limit
    if (seq < HDR_SEQS) begin : g_kept
      always_ff @(posedge clk) begin
        if (content_wr && is_limit && (limit_idx == 4'(seq))) begin
          limit_q[seq] <= LimitW'(merge_word(APB_DATA_W'(limit_q[seq]), hbank_wdata, hbank_wmask));
        end
      end

      assign limit_kept[seq] = limit_q[seq];
    end else begin : g_absent
      assign limit_kept[seq] = '0;
    end
  end

  // derived values, registered while the bank is not valid
  logic [    FieldW-1:0] info_bits;
  logic [    FieldW-1:0] word_bits;
  logic [    FieldW-1:0] parity_bits;
  logic [    FieldW-1:0] perms;
  logic                  code_ok;
  logic                  fields_ok;
  logic                  zero_agree;
  logic                  agree_positive;
  logic [    BoundW-1:0] bound_rhs;
  logic [    FieldW-1:0] bound_factor;
  logic [HDR_SYMS_W-1:0] syms;

  logic [ HDR_BIT_W-1:0] info_bits_q;
  logic [ HDR_BIT_W-1:0] word_bits_q;
  logic [ HDR_PAR_W-1:0] parity_bits_q;
  logic                  fields_ok_q;
  logic [    BoundW-1:0] bound_rhs_q;
  logic [    FieldW-1:0] bound_factor_q;
  logic [HDR_SYMS_W-1:0] syms_q;

  assign info_bits   = FieldW'(code_q.m) * FieldW'(code_q.k);
  assign word_bits   = FieldW'(code_q.m) * FieldW'(code_q.n);
  assign parity_bits = word_bits - info_bits;

  always_comb begin
    case (code_q.mode)
      HDR_MODE_CYCLIC: perms = FieldW'(code_q.n);
      HDR_MODE_SQUARING: perms = FieldW'(code_q.m);
      default: perms = word_bits;
    endcase
  end

  // full-length codes of m = 2 to 6 within the trellis and word sizes
  assign code_ok = (code_q.m >= 4'd2) && (code_q.m <= 4'(HDR_M_MAX)) &&
      ({1'b0, code_q.n} == ((9'd1 << code_q.m) - 9'd1)) && (code_q.k != '0) &&
      (code_q.k < code_q.n) && (parity_bits <= FieldW'(HDR_ROWS)) &&
      (word_bits <= FieldW'(HDR_BITS)) &&
      (!code_q.basis || (code_q.mode == HDR_MODE_CYCLIC));

  always_comb begin
    logic table_ok;
    table_ok       = 1'b1;
    zero_agree     = 1'b1;
    agree_positive = 1'b0;
    for (int unsigned conf = 0; conf < 4; conf++) begin
      logic signed [HDR_ENTRY_W:0] agree;
      logic signed [HDR_ENTRY_W:0] disagree;
      agree = (HDR_ENTRY_W + 1)'($signed(metric_q[2*conf]));
      disagree = (HDR_ENTRY_W + 1)'($signed(metric_q[2*conf+1]));
      table_ok = table_ok && (agree >= disagree) && (agree >= -$signed({2'b00, search_q.delta_t}));
      zero_agree = zero_agree && (agree == '0);
      agree_positive = agree_positive || (agree > 0);
    end
    fields_ok = code_ok && table_ok && (code_q.mode != 2'd3) && (search_q.seqs != '0) &&
        (search_q.seqs <= 5'(HDR_SEQS)) && (FieldW'(search_q.seqs) <= perms) &&
        (search_q.delta_t != '0) && (search_q.delta_t <= HDR_DT_W'(64)) &&
        ((search_q.delta_t & (search_q.delta_t - 1'b1)) == '0) && (steps_q.steps != '0) &&
        (steps_q.steps <= HDR_STEP_W'(HDR_STEP_MAX));
  end

  // L <= P is checked as L * factor <= rhs, so P itself is never divided out
  always_comb begin
    if (zero_agree) begin
      bound_factor = (info_bits << 3) + FieldW'(3);
      bound_rhs    = BoundW'(info_bits) * BoundW'(steps_q.steps) * BoundW'(3);
    end else begin
      bound_factor = agree_positive ? FieldW'(5) : FieldW'(4);
      bound_rhs    = BoundW'(steps_q.steps) - BoundW'(1);
    end
  end

  // header symbols, counted against multiples of m
  always_comb begin
    syms = '0;
    for (int unsigned sym = 0; sym < SymsMax; sym++) begin
      if (FieldW'(sym * GF_M) < word_bits) begin
        syms = syms + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!hbank_valid_q) begin
      info_bits_q    <= HDR_BIT_W'(info_bits);
      word_bits_q    <= HDR_BIT_W'(word_bits);
      parity_bits_q  <= HDR_PAR_W'(parity_bits);
      fields_ok_q    <= fields_ok;
      bound_rhs_q    <= bound_rhs;
      bound_factor_q <= bound_factor;
      syms_q         <= syms;
    end
  end

  // extension limit check, pipelined from the stored descriptor
  // s1: per-limit rules and pair sums, s2: bound compares and quad sums,
  // s3: octet sums and the rule AND, s4: final sum compare
  localparam int unsigned Pairs = HDR_SEQ_MAX / 2;
  localparam int unsigned Quads = HDR_SEQ_MAX / 4;
  localparam int unsigned Octets = HDR_SEQ_MAX / 8;
  localparam int unsigned CheckDepth = 4;
  localparam int unsigned CheckCntW = $clog2(CheckDepth + 1);

  logic [HDR_SEQ_MAX-1:0][LimitW-1:0] limit_used;
  logic [HDR_SEQ_MAX-1:0]             limit_used_s1;
  logic [HDR_SEQ_MAX-1:0]             limit_nz_ok_s1;
  logic [      Pairs-1:0][  LimitW:0] pair_sum_s1;
  logic                               fields_ok_s2;
  logic [HDR_SEQ_MAX-1:0]             bound_ok_s2;
  logic [      Quads-1:0][LimitW+1:0] quad_sum_s2;
  logic                               rules_ok_s3;
  logic [     Octets-1:0][LimitW+2:0] octet_sum_s3;
  logic [       SumW-1:0]             limit_sum;
  logic                               check_ok_q;

  always_comb begin
    for (int unsigned seq = 0; seq < HDR_SEQ_MAX; seq++) begin
      limit_used[seq] = (5'(seq) < search_q.seqs) ? limit_kept[seq] : '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned seq = 0; seq < HDR_SEQ_MAX; seq++) begin
      limit_used_s1[seq]  <= 5'(seq) < search_q.seqs;
      limit_nz_ok_s1[seq] <= (5'(seq) >= search_q.seqs) || (limit_kept[seq] != '0);
    end
    for (int unsigned pair = 0; pair < Pairs; pair++) begin
      pair_sum_s1[pair] <= (LimitW + 1)'(limit_used[2*pair]) + (LimitW + 1)'(limit_used[2*pair+1]);
    end
  end

  // L <= P for each used limit, against the bound registered in s1
  always_ff @(posedge clk) begin
    fields_ok_s2 <= fields_ok_q && (limit_nz_ok_s1 == '1);
    for (int unsigned seq = 0; seq < HDR_SEQ_MAX; seq++) begin
      bound_ok_s2[seq] <= !limit_used_s1[seq] ||
          ((BoundW'(limit_kept[seq]) * BoundW'(bound_factor_q)) <= bound_rhs_q);
    end
    for (int unsigned quad = 0; quad < Quads; quad++) begin
      quad_sum_s2[quad] <= (LimitW + 2)'(pair_sum_s1[2*quad]) +
          (LimitW + 2)'(pair_sum_s1[2*quad+1]);
    end
  end

  always_ff @(posedge clk) begin
    rules_ok_s3 <= fields_ok_s2 && (bound_ok_s2 == '1);
    for (int unsigned octet = 0; octet < Octets; octet++) begin
      octet_sum_s3[octet] <= (LimitW + 3)'(quad_sum_s2[2*octet]) +
          (LimitW + 3)'(quad_sum_s2[2*octet+1]);
    end
  end

  assign limit_sum = SumW'(octet_sum_s3[0]) + SumW'(octet_sum_s3[1]);

  always_ff @(posedge clk) begin
    check_ok_q <= rules_ok_s3 && (limit_sum <= SumW'(HDR_EXT_LIMIT));
  end

  // The check trails a descriptor write by CheckDepth cycles, so a control
  // write waits here until it covers the current contents.
  logic                 desc_wr;
  logic [CheckCntW-1:0] check_wait_q;
  logic                 check_ready;

  assign desc_wr = content_wr && is_desc;
  assign check_ready = check_wait_q == '0;

  always_ff @(posedge clk or negedge rst_edge_n) begin
    if (!rst_edge_n) begin
      check_wait_q <= CheckCntW'(CheckDepth);
    end else if (desc_wr || !check_ready) begin
      check_wait_q <= desc_wr ? CheckCntW'(CheckDepth) : check_wait_q - 1'b1;
    end
  end

  assign hbank_hold = hbank_sel && hbank_wr && is_ctrl && !check_ready;

  // writes to a bank in use are refused, and contents only change while it is not valid
  logic ctrl_word_valid;
  logic check_ok;

  assign ctrl_word_valid = merge_word(APB_DATA_W'(hbank_valid_q), hbank_wdata, hbank_wmask) [0];
  assign check_ok = check_ok_q;

  always_comb begin
    hbank_refused = 1'b0;
    if (hbank_sel && hbank_wr && hbank_mapped) begin
      if (hbank_in_use) begin
        hbank_refused = 1'b1;
      end else if (is_ctrl) begin
        hbank_refused = hbank_wmask[0] && hbank_wdata[0] && !check_ok;
      end else begin
        hbank_refused = hbank_valid_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_edge_n) begin
    if (!rst_edge_n) begin
      hbank_valid_q <= 1'b0;
    end else if (ctrl_wr) begin
      hbank_valid_q <= ctrl_word_valid;
    end
  end

  // read data, unused bits as zero
  code_reg_t   code_rd;
  search_reg_t search_rd;
  steps_reg_t  steps_rd;

  assign code_rd = '{
          pad_basis: '0,
          basis: code_q.basis,
          pad_mode: '0,
          mode: code_q.mode,
          k: code_q.k,
          n: code_q.n,
          pad_m: '0,
          m: code_q.m
      };
  assign search_rd = '{
          bias: search_q.bias,
          pad_dt: 1'b0,
          delta_t: search_q.delta_t,
          pad_seqs: '0,
          seqs: search_q.seqs
      };
  assign steps_rd = '{pad: '0, steps: steps_q.steps};

  always_comb begin
    hbank_rdata = '0;
    if (is_row) begin
      hbank_rdata = rows_q[row_idx][word_idx];
    end else if (is_ctrl) begin
      hbank_rdata = APB_DATA_W'(hbank_valid_q);
    end else if (is_limit) begin
      hbank_rdata = APB_DATA_W'(limit_kept[limit_idx]);
    end else begin
      case (hbank_offset)
        OffCode: hbank_rdata = code_rd;
        OffSearch: hbank_rdata = search_rd;
        OffSteps: hbank_rdata = steps_rd;
        OffMetricLow: hbank_rdata = metric_q[3:0];
        OffMetricHigh: hbank_rdata = metric_q[7:4];
        default: hbank_rdata = '0;
      endcase
    end
  end

  // datapath view
  assign hbank_rows_q = rows_q;

  always_comb begin
    hbank_desc_q = '0;
    for (int unsigned seq = 0; seq < HDR_SEQ_MAX; seq++) begin
      hbank_desc_q.limit[seq] = HDR_LIMIT_W'(limit_kept[seq]);
    end
    hbank_desc_q.metric      = metric_q;
    hbank_desc_q.step_limit  = steps_q.steps;
    hbank_desc_q.bias        = search_q.bias;
    hbank_desc_q.delta_t     = search_q.delta_t;
    hbank_desc_q.seqs        = search_q.seqs;
    hbank_desc_q.mode        = crs_hdr_mode_e'(code_q.mode);
    hbank_desc_q.k           = HDR_N_W'(code_q.k);
    hbank_desc_q.n           = HDR_N_W'(code_q.n);
    hbank_desc_q.m           = HDR_M_W'(code_q.m);
    hbank_desc_q.info_bits   = info_bits_q;
    hbank_desc_q.parity_bits = parity_bits_q;
    hbank_desc_q.word_bits   = word_bits_q;
    hbank_desc_q.syms        = syms_q;
  end

endmodule
