module crs_rx_out
  import crs_pkg::*;
#(
    parameter  int unsigned GF_M      = 10,
    parameter  int unsigned BEAT_SYMS = 48,
    localparam int unsigned SymsW     = BEAT_SYMS * GF_M
) (
    input logic clk,
    input logic rst_n,
    input logic rst_edge_n,

    input logic                      delay_out_valid_q,
    input logic          [ROW_W-1:0] delay_out_row_q,
    input crs_row_side_t             delay_out_side_q,
    input logic          [SymsW-1:0] delay_out_hard_q,

    output logic [QIDX_W-1:0] out_queue_probe_entry,
    input  logic              queue_out_probe_live,
    input  logic [ ROW_W-1:0] queue_out_probe_start_row,

    output logic                   out_queue_fetch_valid,
    output logic      [QIDX_W-1:0] out_queue_fetch_entry,
    input  logic                   queue_out_fetch_valid_q,
    // verilator lint_off UNUSEDSIGNAL
    // only the tag of the profile is reported
    input  crs_desc_t              queue_out_fetch_desc_q,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                   queue_out_fetch_timeout_q,

    output logic                     m_axis_rx_tvalid,
    output logic [        SymsW-1:0] m_axis_rx_tdata,
    output logic [RX_OUT_USER_W-1:0] m_axis_rx_tuser
);

  localparam int unsigned LaneW = $clog2(BEAT_SYMS);
  localparam int unsigned BaseW = N_W + 2;
  localparam int unsigned FixN = 2 * CORR_MAX;
  localparam logic [BaseW-1:0] BeatSyms = BaseW'(BEAT_SYMS);

  typedef struct packed {
    logic          exists;
    crs_row_side_t side;
  } row_ctl_t;

  typedef struct packed {
    logic             hit;
    logic [LaneW-1:0] lane;
    logic [GF_M-1:0]  value;
  } fix_t;

  // probe and fetch
  // The probe answer is combinational from the queue flops, and the fetch
  // leaves from a flop, so the descriptor meets its row in stage 4.
  logic              probe_hit;
  logic [QIDX_W-1:0] probe_entry_q;
  logic              fetch_valid_s1;
  logic [QIDX_W-1:0] fetch_entry_s1;

  assign probe_hit = delay_out_valid_q && delay_out_side_q.sop && queue_out_probe_live &&
      (queue_out_probe_start_row == delay_out_row_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_entry_q  <= '0;
      fetch_valid_s1 <= 1'b0;
    end else begin
      fetch_valid_s1 <= probe_hit;
      if (probe_hit) begin
        probe_entry_q <= probe_entry_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (probe_hit) begin
      fetch_entry_s1 <= probe_entry_q;
    end
  end

  assign out_queue_probe_entry = probe_entry_q;
  assign out_queue_fetch_valid = fetch_valid_s1;
  assign out_queue_fetch_entry = fetch_entry_s1;

  // row pipeline to the descriptor
  row_ctl_t             row_in;
  row_ctl_t             row_s1;
  row_ctl_t             row_s2;
  row_ctl_t             row_s3;
  row_ctl_t             row_s4;
  logic     [SymsW-1:0] hard_s1;
  logic     [SymsW-1:0] hard_s2;
  logic     [SymsW-1:0] hard_s3;
  logic     [SymsW-1:0] hard_s4;

  assign row_in = '{exists: delay_out_valid_q, side: delay_out_valid_q ? delay_out_side_q : '0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_s1 <= '0;
      row_s2 <= '0;
      row_s3 <= '0;
      row_s4 <= '0;
    end else begin
      row_s1 <= row_in;
      row_s2 <= row_s1;
      row_s3 <= row_s2;
      row_s4 <= row_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (delay_out_valid_q) begin
      hard_s1 <= delay_out_hard_q;
    end
    if (row_s1.exists) begin
      hard_s2 <= hard_s1;
    end
    if (row_s2.exists) begin
      hard_s3 <= hard_s2;
    end
    if (row_s3.exists) begin
      hard_s4 <= hard_s3;
    end
  end

  // stage 4: codeword tracking
  crs_row_side_t             side_s4;
  logic                      exists_s4;
  logic                      fetched_s4;
  logic                      sop_s4;
  logic                      eop_new_s4;
  logic                      eop_old_s4;
  logic                      close_old_s4;

  logic                      cur_decode_q;
  logic                      cur_timeout_q;
  logic          [TAG_W-1:0] cur_tag_q;
  crs_kind_e                 cur_kind_q;
  logic          [BaseW-1:0] cur_base_q;
  // verilator lint_off UNUSEDSIGNAL
  // profile fields other than the tag are not reported
  crs_desc_t                 cur_desc_q;
  // verilator lint_on UNUSEDSIGNAL

  assign fetched_s4 = queue_out_fetch_valid_q;
  assign side_s4 = row_s4.side;
  assign exists_s4 = row_s4.exists;
  assign sop_s4 = side_s4.sop;
  assign eop_new_s4 = side_s4.eop && sop_s4 && (side_s4.eop_idx >= side_s4.sop_idx);
  assign eop_old_s4 = side_s4.eop && !eop_new_s4;
  assign close_old_s4 = eop_old_s4 || side_s4.abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_decode_q  <= 1'b0;
      cur_timeout_q <= 1'b0;
      cur_tag_q     <= '0;
      cur_kind_q    <= KIND_PAYLOAD;
      cur_base_q    <= '0;
    end else if (exists_s4) begin
      if (sop_s4) begin
        cur_decode_q  <= fetched_s4 && !eop_new_s4;
        cur_timeout_q <= fetched_s4 && queue_out_fetch_timeout_q;
        cur_tag_q     <= side_s4.sop_tag;
        cur_kind_q    <= side_s4.sop_kind;
        cur_base_q    <= BeatSyms - BaseW'(side_s4.sop_idx);
      end else begin
        if (close_old_s4) begin
          cur_decode_q <= 1'b0;
        end
        if (side_s4.valid) begin
          cur_base_q <= cur_base_q + BeatSyms;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetched_s4) begin
      cur_desc_q <= queue_out_fetch_desc_q;
    end
  end

  // stage 4: corrections that fall into this row
  // Entries 0 to CORR_MAX-1 belong to the codeword open before the row's
  // start, the others to the codeword that starts in it.
  logic                           old_apply_s4;
  logic                           new_apply_s4;
  logic [CORR_MAX-1:0][BaseW-1:0] old_rel_s4;
  logic [CORR_MAX-1:0][BaseW-1:0] new_rel_s4;
  fix_t [    FixN-1:0]            fix_s4;

  assign old_apply_s4 = cur_decode_q && (cur_kind_q == KIND_PAYLOAD) && side_s4.valid &&
      !(cur_desc_q.fail && !cur_desc_q.rescued);
  assign new_apply_s4 = fetched_s4 && (side_s4.sop_kind == KIND_PAYLOAD) &&
      !(queue_out_fetch_desc_q.fail && !queue_out_fetch_desc_q.rescued);

  always_comb begin
    for (int unsigned corr = 0; corr < CORR_MAX; corr++) begin
      old_rel_s4[corr] = BaseW'(cur_desc_q.corr[corr].offset) - cur_base_q;
      new_rel_s4[corr] = BaseW'(queue_out_fetch_desc_q.corr[corr].offset) + BaseW'(side_s4.sop_idx);

      fix_s4[corr].hit = old_apply_s4 && (CORR_CNT_W'(corr) < cur_desc_q.ncorr) &&
          (old_rel_s4[corr] < BeatSyms);
      fix_s4[corr].lane = old_rel_s4[corr][LaneW-1:0];
      fix_s4[corr].value = cur_desc_q.corr[corr].value[GF_M-1:0];

      fix_s4[CORR_MAX+corr].hit = new_apply_s4 &&
          (CORR_CNT_W'(corr) < queue_out_fetch_desc_q.ncorr) && (new_rel_s4[corr] < BeatSyms);
      fix_s4[CORR_MAX+corr].lane = new_rel_s4[corr][LaneW-1:0];
      fix_s4[CORR_MAX+corr].value = queue_out_fetch_desc_q.corr[corr].value[GF_M-1:0];
    end
  end

  // stage 4: header masks, one slice of the changed bits per row
  // A header result that timed out was never written, so its queue word is not read.
  localparam int unsigned HdrBeats = (HDR_BITS_MAX + SymsW - 1) / SymsW;
  localparam int unsigned HdrBeatW = $clog2(HdrBeats + 1);

  // verilator lint_off UNUSEDSIGNAL
  // status fields are read at the end row, and a start row takes the first slice only
  crs_hdr_desc_t                           new_hdr_s4;
  crs_hdr_desc_t                           cur_hdr_s4;
  logic          [HdrBeats-1:0][SymsW-1:0] new_hdr_slices;
  // verilator lint_on UNUSEDSIGNAL
  logic          [HdrBeats-1:0][SymsW-1:0] cur_hdr_slices;
  logic          [HdrBeatW-1:0]            cur_hdr_beat_q;
  logic                                    new_hdr_apply_s4;
  logic                                    cur_hdr_apply_s4;
  logic          [   SymsW-1:0]            hdr_mask_s4;

  assign new_hdr_s4 = crs_hdr_desc_t'(queue_out_fetch_desc_q);
  assign cur_hdr_s4 = crs_hdr_desc_t'(cur_desc_q);
  assign new_hdr_slices = (HdrBeats * SymsW)'(new_hdr_s4.mask);
  assign cur_hdr_slices = (HdrBeats * SymsW)'(cur_hdr_s4.mask);
  assign new_hdr_apply_s4 = fetched_s4 && (side_s4.sop_kind == KIND_HEADER) &&
      !queue_out_fetch_timeout_q;
  assign cur_hdr_apply_s4 = cur_decode_q && (cur_kind_q == KIND_HEADER) && !cur_timeout_q &&
      side_s4.valid && (cur_hdr_beat_q < HdrBeatW'(HdrBeats));

  always_comb begin
    hdr_mask_s4 = '0;
    if (cur_hdr_apply_s4) begin
      hdr_mask_s4 = cur_hdr_slices[cur_hdr_beat_q[HdrBeatW-1:0]];
    end
    if (new_hdr_apply_s4) begin
      hdr_mask_s4 = hdr_mask_s4 | new_hdr_slices[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_hdr_beat_q <= '0;
    end else if (exists_s4 && side_s4.valid) begin
      if (sop_s4) begin
        cur_hdr_beat_q <= HdrBeatW'(1);
      end else if (cur_hdr_beat_q != '1) begin
        cur_hdr_beat_q <= cur_hdr_beat_q + 1'b1;
      end
    end
  end

  // stage 4: status
  // An end at or after the start index closes the codeword started in this
  // row (a header within one beat), any other end closes the older one.
  logic                      end_decode_s4;
  logic                      end_timeout_s4;
  logic          [TAG_W-1:0] end_tag_s4;
  crs_kind_e                 end_kind_s4;
  // verilator lint_off UNUSEDSIGNAL
  // corrections are taken from the stage 4 entries
  crs_desc_t                 end_desc_s4;
  // verilator lint_on UNUSEDSIGNAL
  logic                      end_uncorr_s4;
  logic                      start_mark_s4;
  logic                      tvalid_s4;
  crs_rx_tuser_t             tuser_s4;
  // verilator lint_off UNUSEDSIGNAL
  // the mask is applied from the stage 4 slices
  crs_hdr_desc_t             end_hdr_s4;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    if (eop_new_s4) begin
      end_decode_s4  = fetched_s4;
      end_timeout_s4 = fetched_s4 && queue_out_fetch_timeout_q;
      end_tag_s4     = side_s4.sop_tag;
      end_kind_s4    = side_s4.sop_kind;
      end_desc_s4    = queue_out_fetch_desc_q;
    end else begin
      end_decode_s4  = cur_decode_q;
      end_timeout_s4 = cur_timeout_q;
      end_tag_s4     = cur_tag_q;
      end_kind_s4    = cur_kind_q;
      end_desc_s4    = cur_desc_q;
    end
  end

  assign end_uncorr_s4 = end_decode_s4 && end_desc_s4.fail && !end_desc_s4.rescued;
  assign start_mark_s4 = side_s4.sop || side_s4.rej;
  assign tvalid_s4 = exists_s4 && (side_s4.valid || side_s4.abort);

  always_comb begin
    tuser_s4   = '0;
    end_hdr_s4 = '0;
    if (tvalid_s4) begin
      tuser_s4.nodata = !side_s4.valid;
      tuser_s4.sop    = side_s4.sop;
      tuser_s4.rej    = side_s4.rej;
      if (start_mark_s4) begin
        tuser_s4.sop_idx  = side_s4.sop_idx;
        tuser_s4.sop_kind = side_s4.sop_kind;
        tuser_s4.sop_tag  = side_s4.sop_tag;
      end
      if (side_s4.abort) begin
        tuser_s4.abort      = 1'b1;
        tuser_s4.abort_kind = cur_kind_q;
        tuser_s4.abort_tag  = cur_tag_q;
      end
      if (side_s4.eop) begin
        tuser_s4.eop      = 1'b1;
        tuser_s4.eop_idx  = side_s4.eop_idx;
        tuser_s4.eop_kind = end_kind_s4;
        tuser_s4.overrun  = side_s4.eop_overrun;
        if (end_decode_s4 && (end_kind_s4 == KIND_HEADER)) begin
          end_hdr_s4       = crs_hdr_desc_t'(end_desc_s4);
          tuser_s4.timeout = end_timeout_s4;
          if (end_timeout_s4) begin
            tuser_s4.eop_tag = end_tag_s4;
          end else begin
            tuser_s4.eop_tag  = end_hdr_s4.prof.tag;
            tuser_s4.corr_cnt = end_hdr_s4.fail ? '0 : end_hdr_s4.corr_cnt;
            tuser_s4.uncorr   = end_hdr_s4.fail;
            tuser_s4.lowconf  = end_hdr_s4.lowconf;
          end
        end else if (end_decode_s4) begin
          tuser_s4.eop_tag  = end_desc_s4.prof.tag;
          tuser_s4.corr_cnt = end_uncorr_s4 ? '0 : CNT_W'(end_desc_s4.ncorr);
          tuser_s4.uncorr   = end_uncorr_s4;
          tuser_s4.rescued  = end_desc_s4.rescued;
          tuser_s4.timeout  = end_timeout_s4;
          tuser_s4.lowconf  = end_desc_s4.lowconf;
        end else begin
          tuser_s4.eop_tag = end_tag_s4;
        end
      end
    end
  end

  // stage 5: corrections by lane
  fix_t          [ FixN-1:0] fix_s5;
  logic                      exists_s5;
  logic                      tvalid_s5;
  crs_rx_tuser_t             tuser_s5;
  logic          [SymsW-1:0] hard_s5;
  logic          [SymsW-1:0] hdr_mask_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exists_s5 <= 1'b0;
      tvalid_s5 <= 1'b0;
    end else begin
      exists_s5 <= exists_s4;
      tvalid_s5 <= tvalid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (exists_s4) begin
      fix_s5      <= fix_s4;
      tuser_s5    <= tuser_s4;
      hard_s5     <= hard_s4;
      hdr_mask_s5 <= hdr_mask_s4;
    end
  end

  // stage 6: XOR mask of the row
  logic          [BEAT_SYMS-1:0][GF_M-1:0] mask_s5;
  logic          [BEAT_SYMS-1:0][GF_M-1:0] mask_s6;
  logic                                    exists_s6;
  logic                                    tvalid_s6;
  crs_rx_tuser_t                           tuser_s6;
  logic          [    SymsW-1:0]           hard_s6;

  always_comb begin
    mask_s5 = hdr_mask_s5;
    for (int unsigned lane = 0; lane < BEAT_SYMS; lane++) begin
      for (int unsigned fix = 0; fix < FixN; fix++) begin
        if (fix_s5[fix].hit && (fix_s5[fix].lane == LaneW'(lane))) begin
          mask_s5[lane] = mask_s5[lane] ^ fix_s5[fix].value;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exists_s6 <= 1'b0;
      tvalid_s6 <= 1'b0;
    end else begin
      exists_s6 <= exists_s5;
      tvalid_s6 <= tvalid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (exists_s5) begin
      mask_s6  <= mask_s5;
      tuser_s6 <= tuser_s5;
      hard_s6  <= hard_s5;
    end
  end

  // stage 7: patch
  logic                      exists_s7;
  logic                      tvalid_s7;
  crs_rx_tuser_t             tuser_s7;
  logic          [SymsW-1:0] data_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exists_s7 <= 1'b0;
      tvalid_s7 <= 1'b0;
    end else begin
      exists_s7 <= exists_s6;
      tvalid_s7 <= tvalid_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (exists_s6) begin
      tuser_s7 <= tuser_s6;
      data_s7  <= tuser_s6.nodata || !tvalid_s6 ? '0 : hard_s6 ^ mask_s6;
    end
  end

  // output, on the edge-aligned reset because the register block counts it
  always_ff @(posedge clk or negedge rst_edge_n) begin
    if (!rst_edge_n) begin
      m_axis_rx_tvalid <= 1'b0;
      m_axis_rx_tuser  <= '0;
    end else begin
      m_axis_rx_tvalid <= tvalid_s7;
      m_axis_rx_tuser  <= tvalid_s7 ? tuser_s7 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (exists_s7) begin
      m_axis_rx_tdata <= data_s7;
    end
  end

endmodule
