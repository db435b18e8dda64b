module crs_rx_front_fv
  import crs_pkg::*;
#(
    parameter int unsigned GF_M      = 2,
    parameter int unsigned BEAT_SYMS = 4,
    parameter int unsigned N_MAX     = 63
) (
    input logic clk,

    input logic                                                            s_axis_rx_tvalid,
    input logic             [GF_M*BEAT_SYMS*(1+REL_W)-1:0]                 s_axis_rx_tdata,
    input crs_rx_in_tuser_t                                                s_axis_rx_tuser,
    input logic                                                            commit,
    input crs_profile_t                                                    commit_prof,
    input logic             [                         1:0]                 hbank_valid,
    input logic             [                         1:0][HDR_SYMS_W-1:0] hbank_syms
);

  localparam int unsigned NMin = CW_MIN_CYCLES * BEAT_SYMS;
  localparam int unsigned BlockMax = 64 * BEAT_SYMS;

  // profiles that the register block lets through
  function automatic logic prof_ok(input crs_profile_t prof);
    return (prof.n >= N_W'(NMin)) && (prof.n <= N_W'(N_MAX)) && (prof.ilv != '1) &&
        ((BLK_W'(prof.n) << prof.ilv) <= BLK_W'(BlockMax));
  endfunction

  // a header start carries its profile at depth 1
  function automatic crs_profile_t start_prof(input crs_profile_t prof, input crs_kind_e kind);
    crs_profile_t start;
    start = prof;
    if (kind == KIND_HEADER) start.ilv = '0;
    return start;
  endfunction

  logic rst_n;
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // register side: the profile changes only with its commit pulse
  crs_profile_t regs_prof_q;
  logic         regs_commit_q;

  always_ff @(posedge clk) begin
    if (init_q) begin
      regs_commit_q <= 1'b0;
    end else begin
      regs_commit_q <= commit;
      if (commit) regs_prof_q <= commit_prof;
    end
  end

  always_comb begin
    assume (prof_ok(commit_prof));
    assume (hbank_syms[0] >= HDR_SYMS_W'(NMin) && hbank_syms[1] >= HDR_SYMS_W'(NMin));
    if (init_q) assume (prof_ok(regs_prof_q));
  end

  logic                       tready;
  logic       [    TAG_W-1:0] cur_tag;
  logic                       pend;
  crs_marks_t                 marks;
  logic       [BEAT_SYMS-1:0] ers;

  crs_rx_front #(
      .GF_M     (GF_M),
      .BEAT_SYMS(BEAT_SYMS),
      .N_MAX    (N_MAX)
  ) dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .rst_edge_n              (rst_n),
      .s_axis_rx_tvalid        (s_axis_rx_tvalid),
      .s_axis_rx_tready        (tready),
      .s_axis_rx_tdata         (s_axis_rx_tdata),
      .s_axis_rx_tuser         (s_axis_rx_tuser),
      .regs_front_commit_q     (regs_commit_q),
      .regs_front_prof_q       (regs_prof_q),
      .regs_front_hbank_valid_q(hbank_valid),
      .regs_front_hbank_syms_q (hbank_syms),
      .front_regs_cur_tag_q    (cur_tag),
      .front_regs_pend_q       (pend),
      .front_regs_hbank_use_q  (),
      .front_rx_marks_q        (marks),
      .front_rx_hard_q         (),
      .front_rx_second_q       (),
      .front_rx_conf_q         (),
      .front_rx_bitconf_q      (),
      .front_rx_ers_q          (ers),
      .front_ers_valid_q       (),
      .front_ers_ilv_q         (),
      .front_ers_cw_q          ()
  );

  // newest committed profile, delayed to the output row
  crs_profile_t [FRONT_LATENCY:0] newest_q;
  logic         [FRONT_LATENCY:0] settled_q;

  always_ff @(posedge clk) begin
    if (init_q) begin
      settled_q <= '0;
    end else begin
      newest_q  <= {newest_q[FRONT_LATENCY-1:0], regs_prof_q};
      settled_q <= {settled_q[FRONT_LATENCY-1:0], 1'b1};
    end
  end

  // profile of the codeword open at the output
  logic         open_q;
  crs_profile_t open_prof_q;
  logic         open_out;
  crs_profile_t open_prof_out;
  logic         open_s3;
  crs_profile_t open_prof_s3;

  // open state after the output row, then after the stage 3 row
  always_comb begin
    open_out      = open_q;
    open_prof_out = open_prof_q;
    if (marks.eop || marks.abort) open_out = 1'b0;
    if (marks.sop) begin
      open_out      = 1'b1;
      open_prof_out = marks.sop_prof;
    end

    open_s3      = open_out;
    open_prof_s3 = open_prof_out;
    if (dut.marks_s3.eop || dut.marks_s3.abort) open_s3 = 1'b0;
    if (dut.marks_s3.sop) begin
      open_s3      = 1'b1;
      open_prof_s3 = dut.marks_s3.sop_prof;
    end
  end

  always_ff @(posedge clk) begin
    if (init_q) begin
      open_q <= 1'b0;
    end else begin
      open_q      <= open_out;
      open_prof_q <= open_prof_out;
    end
  end

  // queue entries, I for each block that ends
  logic              entry_alloc;
  logic [QIDX_W-1:0] entry_q;
  logic [QIDX_W-1:0] entry_out;

  assign entry_alloc = marks.eop && !marks.eop_overrun;
  assign entry_out   = entry_q + (entry_alloc ? QIDX_W'(ilv_depth(marks.eop_prof.ilv)) : '0);

  always_ff @(posedge clk) begin
    if (init_q) entry_q <= '0;
    else entry_q <= entry_out;
  end

  logic [TAG_W-1:0] cur_tag_q;
  logic [TAG_W-1:0] newest_tag_q;

  always_ff @(posedge clk) begin
    cur_tag_q    <= cur_tag;
    newest_tag_q <= newest_q[0].tag;
  end

  always_comb begin
    if (rst_n) begin
      if (marks.eop && open_q) assert (marks.eop_prof == open_prof_q);
      if (marks.sop && settled_q[FRONT_LATENCY])
        assert (marks.sop_prof == start_prof(newest_q[FRONT_LATENCY-1], marks.sop_kind));
      if (settled_q[2] && cur_tag != cur_tag_q) assert (cur_tag == newest_tag_q);
      if (entry_alloc) assert (marks.eop_entry == entry_q);
      if (marks.eop && marks.eop_kind == KIND_HEADER) assert (marks.eop_prof.ilv == '0);
      if (marks.mark_err) assert (marks.valid);
      if (marks.valid && !open_q && !marks.sop) assert (ers == '0);
    end
  end

  // induction invariants
  always_comb begin
    if (rst_n) begin
      assert ((settled_q[FRONT_LATENCY:1] & ~settled_q[FRONT_LATENCY-1:0]) == '0);
      assert (dut.prof_loaded_s1 == settled_q[0] && dut.status_synced_s1 == settled_q[0]);
      assert (tready == settled_q[1]);
      if (dut.accept_s1) assert (settled_q[2]);
      if (dut.accept_s2) assert (settled_q[3]);
      if (dut.marks_s3.valid) assert (settled_q[FRONT_LATENCY]);
      if (marks.valid) assert (settled_q[FRONT_LATENCY]);
      if (dut.start_s2 || dut.rej_s2) assert (dut.accept_s2);
      if (dut.marks_s3.sop || dut.marks_s3.rej) assert (dut.marks_s3.valid);
      if (marks.sop || marks.rej) assert (marks.valid);
      assert (dut.mark_valid_s2 == dut.accept_s2);
      if (dut.mark_err_s2) assert (dut.accept_s2);
      if (dut.marks_s3.mark_err) assert (dut.marks_s3.valid);
      if (dut.marks_s3.valid && !open_out && !dut.marks_s3.sop) assert (dut.ers_s3 == '0);

      // profile registers hold the newest commit
      assert (prof_ok(regs_prof_q));
      if (settled_q[0]) begin
        if (!regs_commit_q) assert (regs_prof_q == newest_q[0]);
        assert (dut.adopt_prof_s1 == newest_q[0]);
        assert (prof_ok(dut.cur_prof_s1));
        assert (cur_tag == dut.cur_prof_s1.tag && pend == dut.pend_valid_s1);
      end
      if (dut.start_s2) begin
        assert (dut.prof_s2 == start_prof(newest_q[1], dut.kind_s2));
        assert (dut.start_span_s2 >= NMin);
      end
      if (dut.marks_s3.sop)
        assert (dut.marks_s3.sop_prof == start_prof(newest_q[2], dut.marks_s3.sop_kind));

      // framing state follows the rows already issued
      assert (dut.open_s2 == open_s3);
      if (dut.open_s2) assert (dut.open_ctx_s2.prof == open_prof_s3);
      if (dut.marks_s3.eop) assert (open_out && dut.marks_s3.eop_prof == open_prof_out);
      if (marks.eop) assert (open_q);
      assert (dut.entry_s3 == entry_out);
      if (dut.open_s2 && dut.open_ctx_s2.kind == KIND_HEADER)
        assert (dut.open_ctx_s2.prof.ilv == '0);
      if (dut.marks_s3.eop && dut.marks_s3.eop_kind == KIND_HEADER)
        assert (dut.marks_s3.eop_prof.ilv == '0);
    end
  end

endmodule
