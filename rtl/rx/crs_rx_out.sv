module crs_rx_out
  import crs_pkg::*;
#(
    parameter  int unsigned GF_M       = 10,
    parameter  int unsigned BEAT_SYMS  = 48,
    parameter  int unsigned CORR_LIMIT = CORR_MAX,
    localparam int unsigned SymsW      = BEAT_SYMS * GF_M
) (
    input logic clk,
    input logic rst_n,
    input logic rst_edge_n,

    input logic                      delay_out_valid_q,
    input logic          [ROW_W-1:0] delay_out_row_q,
    input crs_row_side_t             delay_out_side_q,
    input logic          [SymsW-1:0] delay_out_hard_q,

    output logic [QIDX_W-1:0]            out_queue_probe_entry,
    input  logic [       1:0]            queue_out_probe_live,
    input  logic [       1:0][ROW_W-1:0] queue_out_probe_start_row,
    input  logic [       1:0][ILV_W-1:0] queue_out_probe_ilv,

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
  localparam int unsigned BaseW = BLK_W + 2;
  localparam logic [BaseW-1:0] BeatSyms = BaseW'(BEAT_SYMS);

  if (CORR_LIMIT < 1 || CORR_LIMIT > CORR_MAX) begin : g_check
    $error("crs_rx_out: unsupported parameters");
  end

  typedef struct packed {
    logic          exists;
    crs_row_side_t side;
  } row_ctl_t;

  typedef struct packed {
    logic             hit;
    logic [LaneW-1:0] lane;
    logic [GF_M-1:0]  value;
  } fix_t;

  typedef fix_t [CORR_LIMIT-1:0] cw_fix_t;

  // probe and fetch
  // The I entries of a block are fetched in consecutive cycles, the first one
  // I - 1 rows ahead of the start row, so the last descriptor still meets the
  // start row in stage 4. An entry goes one cycle early when the next entry
  // opens a block that is due in the next cycle.
  logic [       1:0][ROW_W-1:0] probe_dist;
  logic [       1:0][ROW_W-1:0] probe_depth;
  logic [       1:0]            probe_due;
  logic                         probe_go;
  logic                         probe_first;
  logic [SLOT_W-1:0]            probe_slot;
  logic                         probe_set;
  logic [QIDX_W-1:0]            probe_entry_q;
  logic                         burst_q;
  logic [ ROW_W-1:0]            burst_row_q;
  logic [SLOT_W-1:0]            burst_slot_q;
  logic                         fetch_set_q;
  logic                         fetch_valid_s1;
  logic [QIDX_W-1:0]            fetch_entry_s1;

  always_comb begin
    for (int unsigned probe = 0; probe < 2; probe++) begin
      probe_dist[probe]  = queue_out_probe_start_row[probe] - delay_out_row_q;
      probe_depth[probe] = ROW_W'(ilv_depth(queue_out_probe_ilv[probe]));
    end
  end

  assign probe_due[0] = queue_out_probe_live[0] && (probe_dist[0] < probe_depth[0]);
  assign probe_due[1] = queue_out_probe_live[1] &&
      (queue_out_probe_start_row[1] != queue_out_probe_start_row[0]) &&
      (probe_dist[1] <= probe_depth[1]);
  assign probe_go = delay_out_valid_q && queue_out_probe_live[0] && (probe_due != '0);
  assign probe_first = !(burst_q && (queue_out_probe_start_row[0] == burst_row_q));
  assign probe_slot = probe_first ? '0 : burst_slot_q + 1'b1;
  assign probe_set = probe_first ? !fetch_set_q : fetch_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_entry_q  <= '0;
      burst_q        <= 1'b0;
      fetch_set_q    <= 1'b0;
      fetch_valid_s1 <= 1'b0;
    end else begin
      burst_q        <= probe_go;
      fetch_valid_s1 <= probe_go;
      if (probe_go) begin
        probe_entry_q <= probe_entry_q + 1'b1;
        fetch_set_q   <= probe_set;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (probe_go) begin
      burst_row_q    <= queue_out_probe_start_row[0];
      burst_slot_q   <= probe_slot;
      fetch_entry_s1 <= probe_entry_q;
    end
  end

  assign out_queue_probe_entry = probe_entry_q;
  assign out_queue_fetch_valid = fetch_valid_s1;
  assign out_queue_fetch_entry = fetch_entry_s1;

  // descriptors waiting for their start row
  // Rows leave the delay line one a cycle, so a block's start row reaches
  // stage 4 exactly dist + 4 cycles after its first fetch, and the take is
  // scheduled then. Descriptors that arrive early wait in one of two sets,
  // used by blocks in turn. A block's set is taken before the block two
  // places behind it sees its first descriptor, because that block's fetches
  // start at least I + 1 cycles later.
  localparam int unsigned TakeDepth = ILV_MAX + 3;

  logic      [          3:0]              fetch_set_pipe_q;
  logic      [          3:0][ SLOT_W-1:0] fetch_slot_pipe_q;
  logic                                   arrive;
  logic                                   arrive_set;
  logic      [   SLOT_W-1:0]              arrive_slot;
  logic      [          1:0][ILV_MAX-1:0] pend_got_q;
  logic      [          1:0][ILV_MAX-1:0] pend_timeout_q;
  crs_desc_t [          1:0][ILV_MAX-1:0] pend_desc_q;
  logic      [TakeDepth-1:0]              take_due_q;
  logic      [TakeDepth-1:0]              take_set_q;
  logic      [TakeDepth-1:0]              take_due_d;
  logic      [TakeDepth-1:0]              take_set_d;
  logic                                   take_s4;
  logic                                   take_set_s4;

  assign arrive      = queue_out_fetch_valid_q;
  assign arrive_set  = fetch_set_pipe_q[3];
  assign arrive_slot = fetch_slot_pipe_q[3];

  always_ff @(posedge clk) begin
    fetch_set_pipe_q  <= {fetch_set_pipe_q[2:0], probe_set};
    fetch_slot_pipe_q <= {fetch_slot_pipe_q[2:0], probe_slot};
  end

  always_comb begin
    take_due_d = {1'b0, take_due_q[TakeDepth-1:1]};
    take_set_d = {1'b0, take_set_q[TakeDepth-1:1]};
    if (probe_go && probe_first && (probe_dist[0] < ROW_W'(ILV_MAX))) begin
      take_due_d[probe_dist[0][SLOT_W-1:0]+3] = 1'b1;
      take_set_d[probe_dist[0][SLOT_W-1:0]+3] = probe_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_due_q <= '0;
    end else begin
      take_due_q <= take_due_d;
    end
  end

  always_ff @(posedge clk) begin
    take_set_q <= take_set_d;
  end

  assign take_set_s4 = take_set_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_got_q <= '0;
    end else begin
      if (arrive) begin
        pend_got_q[arrive_set][arrive_slot] <= 1'b1;
      end
      if (take_s4) begin
        pend_got_q[take_set_s4] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arrive) begin
      pend_desc_q[arrive_set][arrive_slot]    <= queue_out_fetch_desc_q;
      pend_timeout_q[arrive_set][arrive_slot] <= queue_out_fetch_timeout_q;
    end
  end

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

  // stage 4: descriptors of the block opened in this row
  // The last one can arrive in this cycle and is taken from the queue directly.
  crs_desc_t [ILV_MAX-1:0] new_desc_s4;
  logic      [ILV_MAX-1:0] new_got_s4;
  logic      [ILV_MAX-1:0] new_timeout_s4;
  logic      [  ILV_W-1:0] new_ilv_s4;

  always_comb begin
    for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
      if (arrive && (arrive_set == take_set_s4) && (arrive_slot == SLOT_W'(slot))) begin
        new_desc_s4[slot]    = queue_out_fetch_desc_q;
        new_got_s4[slot]     = take_s4;
        new_timeout_s4[slot] = take_s4 && queue_out_fetch_timeout_q;
      end else begin
        new_desc_s4[slot] = pend_desc_q[take_set_s4][slot];
        new_got_s4[slot] = take_s4 && pend_got_q[take_set_s4][slot];
        new_timeout_s4[slot] = take_s4 && pend_got_q[take_set_s4][slot] &&
            pend_timeout_q[take_set_s4][slot];
      end
    end
  end

  // stage 4: block tracking
  crs_row_side_t               side_s4;
  logic                        exists_s4;
  logic                        sop_s4;
  logic                        eop_new_s4;
  logic                        eop_old_s4;
  logic                        close_old_s4;

  logic          [ILV_MAX-1:0] cur_got_q;
  logic          [ILV_MAX-1:0] cur_timeout_q;
  logic          [  TAG_W-1:0] cur_tag_q;
  crs_kind_e                   cur_kind_q;
  logic          [  ILV_W-1:0] cur_ilv_q;
  logic          [ SLOT_W-1:0] cur_phase_q;
  logic          [  BaseW-1:0] cur_base_q;
  // verilator lint_off UNUSEDSIGNAL
  // profile fields other than the tag are not reported
  crs_desc_t     [ILV_MAX-1:0] cur_desc_q;
  // verilator lint_on UNUSEDSIGNAL

  assign side_s4 = row_s4.side;
  assign exists_s4 = row_s4.exists;
  assign sop_s4 = side_s4.sop;
  assign take_s4 = take_due_q[0] && exists_s4 && sop_s4;
  assign new_ilv_s4 = (side_s4.sop_kind == KIND_HEADER) ? '0 : side_s4.sop_ilv;
  assign eop_new_s4 = side_s4.eop && sop_s4 && (side_s4.eop_idx >= side_s4.sop_idx);
  assign eop_old_s4 = side_s4.eop && !eop_new_s4;
  assign close_old_s4 = eop_old_s4 || side_s4.abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_got_q     <= '0;
      cur_timeout_q <= '0;
      cur_tag_q     <= '0;
      cur_kind_q    <= KIND_PAYLOAD;
      cur_ilv_q     <= '0;
      cur_phase_q   <= '0;
      cur_base_q    <= '0;
    end else if (exists_s4) begin
      if (sop_s4) begin
        cur_got_q     <= eop_new_s4 ? '0 : new_got_s4;
        cur_timeout_q <= new_timeout_s4;
        cur_tag_q     <= side_s4.sop_tag;
        cur_kind_q    <= side_s4.sop_kind;
        cur_ilv_q     <= new_ilv_s4;
        cur_phase_q   <= side_s4.sop_idx[SLOT_W-1:0];
        cur_base_q    <= BeatSyms - BaseW'(side_s4.sop_idx);
      end else begin
        if (close_old_s4) begin
          cur_got_q <= '0;
        end
        if (side_s4.valid) begin
          cur_base_q <= cur_base_q + BeatSyms;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
      if (new_got_s4[slot]) begin
        cur_desc_q[slot] <= new_desc_s4[slot];
      end
    end
  end

  // stage 4: corrections that fall into this row
  // Offset j of codeword c is line symbol I·j + c of the block. Lane l of a
  // block belongs to codeword (l - r) mod I, so the lanes of one class l mod 4
  // see one codeword of each block, and every lane compares the corrections
  // of two codewords only.
  logic    [ILV_MAX-1:0] old_apply_s4;
  logic    [ILV_MAX-1:0] new_apply_s4;
  cw_fix_t [ILV_MAX-1:0] old_cw_fix_s4;
  cw_fix_t [ILV_MAX-1:0] new_cw_fix_s4;
  cw_fix_t [ILV_MAX-1:0] old_fix_s4;
  cw_fix_t [ILV_MAX-1:0] new_fix_s4;
  logic    [ SLOT_W-1:0] old_mask_s4;
  logic    [ SLOT_W-1:0] new_mask_s4;

  always_comb begin
    for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
      old_apply_s4[slot] = cur_got_q[slot] && (cur_kind_q == KIND_PAYLOAD) && side_s4.valid &&
          !(cur_desc_q[slot].fail && !cur_desc_q[slot].rescued);
      new_apply_s4[slot] = new_got_s4[slot] && (side_s4.sop_kind == KIND_PAYLOAD) &&
          !(new_desc_s4[slot].fail && !new_desc_s4[slot].rescued);
      for (int unsigned corr = 0; corr < CORR_LIMIT; corr++) begin
        logic [BaseW-1:0] old_line;
        logic [BaseW-1:0] new_line;
        logic [BaseW-1:0] old_rel;
        logic [BaseW-1:0] new_rel;
        old_line = (BaseW'(cur_desc_q[slot].corr[corr].offset) << cur_ilv_q) | BaseW'(slot);
        new_line = (BaseW'(new_desc_s4[slot].corr[corr].offset) << new_ilv_s4) | BaseW'(slot);
        old_rel = old_line - cur_base_q;
        new_rel = new_line + BaseW'(side_s4.sop_idx);
        old_cw_fix_s4[slot][corr].hit = old_apply_s4[slot] &&
            (CORR_CNT_W'(corr) < cur_desc_q[slot].ncorr) && (old_rel < BeatSyms);
        old_cw_fix_s4[slot][corr].lane = old_rel[LaneW-1:0];
        old_cw_fix_s4[slot][corr].value = cur_desc_q[slot].corr[corr].value[GF_M-1:0];
        new_cw_fix_s4[slot][corr].hit = new_apply_s4[slot] &&
            (CORR_CNT_W'(corr) < new_desc_s4[slot].ncorr) && (new_rel < BeatSyms);
        new_cw_fix_s4[slot][corr].lane = new_rel[LaneW-1:0];
        new_cw_fix_s4[slot][corr].value = new_desc_s4[slot].corr[corr].value[GF_M-1:0];
      end
    end
  end

  assign old_mask_s4 = SLOT_W'(ilv_depth(cur_ilv_q) - 1'b1);
  assign new_mask_s4 = SLOT_W'(ilv_depth(new_ilv_s4) - 1'b1);

  always_comb begin
    for (int unsigned lane_class = 0; lane_class < ILV_MAX; lane_class++) begin
      old_fix_s4[lane_class] = old_cw_fix_s4[(SLOT_W'(lane_class)-cur_phase_q)&old_mask_s4];
      new_fix_s4[lane_class] =
          new_cw_fix_s4[(SLOT_W'(lane_class) - side_s4.sop_idx[SLOT_W-1:0]) & new_mask_s4];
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

  assign new_hdr_s4 = crs_hdr_desc_t'(new_desc_s4[0]);
  assign cur_hdr_s4 = crs_hdr_desc_t'(cur_desc_q[0]);
  assign new_hdr_slices = (HdrBeats * SymsW)'(new_hdr_s4.mask);
  assign cur_hdr_slices = (HdrBeats * SymsW)'(cur_hdr_s4.mask);
  assign new_hdr_apply_s4 = new_got_s4[0] && (side_s4.sop_kind == KIND_HEADER) &&
      !new_timeout_s4[0];
  assign cur_hdr_apply_s4 = cur_got_q[0] && (cur_kind_q == KIND_HEADER) && !cur_timeout_q[0] &&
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
  // An end at or after the start index closes the block started in this row
  // (a header within one beat), any other end closes the older one.
  logic          [ILV_MAX-1:0] end_got_s4;
  logic          [ILV_MAX-1:0] end_timeout_s4;
  logic          [ILV_MAX-1:0] end_uncorr_s4;
  logic          [  TAG_W-1:0] end_tag_s4;
  crs_kind_e                   end_kind_s4;
  logic          [  ILV_W-1:0] end_ilv_s4;
  // verilator lint_off UNUSEDSIGNAL
  // corrections are taken from the stage 4 entries
  crs_desc_t     [ILV_MAX-1:0] end_desc_s4;
  // verilator lint_on UNUSEDSIGNAL
  logic                        start_mark_s4;
  logic                        tvalid_s4;
  crs_rx_tuser_t               tuser_s4;
  // verilator lint_off UNUSEDSIGNAL
  // the mask is applied from the stage 4 slices
  crs_hdr_desc_t               end_hdr_s4;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    if (eop_new_s4) begin
      end_got_s4     = new_got_s4;
      end_timeout_s4 = new_timeout_s4;
      end_tag_s4     = side_s4.sop_tag;
      end_kind_s4    = side_s4.sop_kind;
      end_ilv_s4     = new_ilv_s4;
      end_desc_s4    = new_desc_s4;
    end else begin
      end_got_s4     = cur_got_q;
      end_timeout_s4 = cur_timeout_q;
      end_tag_s4     = cur_tag_q;
      end_kind_s4    = cur_kind_q;
      end_ilv_s4     = cur_ilv_q;
      end_desc_s4    = cur_desc_q;
    end
    for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
      end_uncorr_s4[slot] = end_got_s4[slot] && end_desc_s4[slot].fail &&
          !end_desc_s4[slot].rescued;
    end
  end

  assign start_mark_s4 = side_s4.sop || side_s4.rej;
  assign tvalid_s4 = exists_s4 && (side_s4.valid || side_s4.abort);

  always_comb begin
    tuser_s4   = '0;
    end_hdr_s4 = '0;
    if (tvalid_s4) begin
      tuser_s4.nodata = !side_s4.valid;
      tuser_s4.sop    = side_s4.sop;
      tuser_s4.rej    = side_s4.rej;
      tuser_s4.mark_err = side_s4.mark_err;
      if (start_mark_s4) begin
        tuser_s4.sop_idx  = side_s4.sop_idx;
        tuser_s4.sop_kind = side_s4.sop_kind;
        tuser_s4.sop_tag  = side_s4.sop_tag;
      end
      if (side_s4.abort) begin
        tuser_s4.abort      = 1'b1;
        tuser_s4.abort_kind = cur_kind_q;
        tuser_s4.abort_tag  = cur_tag_q;
        tuser_s4.abort_ilv  = cur_ilv_q;
      end
      if (side_s4.eop) begin
        tuser_s4.eop      = 1'b1;
        tuser_s4.eop_idx  = side_s4.eop_idx;
        tuser_s4.eop_kind = end_kind_s4;
        tuser_s4.eop_ilv  = end_ilv_s4;
        tuser_s4.overrun  = side_s4.eop_overrun;
        if (end_got_s4[0] && (end_kind_s4 == KIND_HEADER)) begin
          end_hdr_s4       = crs_hdr_desc_t'(end_desc_s4[0]);
          tuser_s4.timeout = end_timeout_s4[0];
          if (end_timeout_s4[0]) begin
            tuser_s4.eop_tag = end_tag_s4;
          end else begin
            tuser_s4.eop_tag  = end_hdr_s4.prof.tag;
            tuser_s4.corr_cnt = end_hdr_s4.fail ? '0 : end_hdr_s4.corr_cnt;
            tuser_s4.uncorr   = end_hdr_s4.fail;
            tuser_s4.lowconf  = end_hdr_s4.lowconf;
          end
        end else if (end_got_s4[0]) begin
          tuser_s4.eop_tag = end_desc_s4[0].prof.tag;
          tuser_s4.corr_cnt = end_uncorr_s4[0] ? '0 : CNT_W'(end_desc_s4[0].ncorr);
          tuser_s4.uncorr = end_uncorr_s4[0];
          tuser_s4.rescued = end_desc_s4[0].rescued;
          tuser_s4.timeout = end_timeout_s4[0];
          tuser_s4.lowconf = end_desc_s4[0].lowconf;
          tuser_s4.eop_ers[0] = end_desc_s4[0].ers;
        end else begin
          tuser_s4.eop_tag = end_tag_s4;
        end
        for (int unsigned slot = 1; slot < ILV_MAX; slot++) begin
          if (end_got_s4[slot] && (end_kind_s4 == KIND_PAYLOAD) &&
              ((ILV_MAX + 1)'(slot) < ilv_depth(
                  end_ilv_s4
              ))) begin
            tuser_s4.eop_slot[slot-1].corr_cnt =
                end_uncorr_s4[slot] ? '0 : CNT_W'(end_desc_s4[slot].ncorr);
            tuser_s4.eop_slot[slot-1].uncorr = end_uncorr_s4[slot];
            tuser_s4.eop_slot[slot-1].rescued = end_desc_s4[slot].rescued;
            tuser_s4.eop_slot[slot-1].timeout = end_timeout_s4[slot];
            tuser_s4.eop_slot[slot-1].lowconf = end_desc_s4[slot].lowconf;
            tuser_s4.eop_ers[slot] = end_desc_s4[slot].ers;
          end
        end
      end
    end
  end

  // stage 5: corrections by lane
  cw_fix_t       [ILV_MAX-1:0] old_fix_s5;
  cw_fix_t       [ILV_MAX-1:0] new_fix_s5;
  logic                        exists_s5;
  logic                        tvalid_s5;
  crs_rx_tuser_t               tuser_s5;
  logic          [  SymsW-1:0] hard_s5;
  logic          [  SymsW-1:0] hdr_mask_s5;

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
      old_fix_s5  <= old_fix_s4;
      new_fix_s5  <= new_fix_s4;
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
      for (int unsigned corr = 0; corr < CORR_LIMIT; corr++) begin
        fix_t old_fix;
        fix_t new_fix;
        old_fix = old_fix_s5[lane%ILV_MAX][corr];
        new_fix = new_fix_s5[lane%ILV_MAX][corr];
        if (old_fix.hit && (old_fix.lane == LaneW'(lane))) begin
          mask_s5[lane] = mask_s5[lane] ^ old_fix.value;
        end
        if (new_fix.hit && (new_fix.lane == LaneW'(lane))) begin
          mask_s5[lane] = mask_s5[lane] ^ new_fix.value;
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
