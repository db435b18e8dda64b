module crs_soft_queue
  import crs_pkg::*;
#(
    parameter int unsigned CORR_LIMIT = CORR_MAX
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // only the end fields allocate entries
    input crs_marks_t front_queue_marks_q,
    // verilator lint_on UNUSEDSIGNAL

    input logic                   chien_queue_wr_valid_q,
    input logic      [QIDX_W-1:0] chien_queue_wr_entry_q,
    input crs_desc_t              chien_queue_wr_desc_q,

    input  logic                    soft_queue_claim_valid_q,
    input  logic       [QIDX_W-1:0] soft_queue_claim_entry_q,
    input  logic                    soft_queue_merge_valid_q,
    input  crs_merge_t              soft_queue_merge_q,
    output logic                    queue_soft_merge_ack_q,
    output logic                    queue_soft_merge_drop_q,

    input  logic                    hdr_queue_claim_valid_q,
    input  logic       [QIDX_W-1:0] hdr_queue_claim_entry_q,
    input  logic                    hdr_queue_merge_valid_q,
    input  crs_merge_t              hdr_queue_merge_q,
    output logic                    queue_hdr_merge_ack_q,
    output logic                    queue_hdr_merge_drop_q,

    input  logic [QIDX_W-1:0]            out_queue_probe_entry,
    output logic [       1:0]            queue_out_probe_live,
    output logic [       1:0][ROW_W-1:0] queue_out_probe_start_row,
    output logic [       1:0][ILV_W-1:0] queue_out_probe_ilv,

    input  logic                   out_queue_fetch_valid,
    input  logic      [QIDX_W-1:0] out_queue_fetch_entry,
    output logic                   queue_out_fetch_valid_q,
    output crs_desc_t              queue_out_fetch_desc_q,
    output logic                   queue_out_fetch_timeout_q
);

  // The Forney pool finishes codewords with few roots sooner than their
  // predecessors could be written, so hard results can arrive on consecutive
  // cycles. Four entries cover the solver's own backlog of ended codewords.
  localparam int unsigned HARD_FIFO_DEPTH = 4;
  localparam int unsigned HARD_FIFO_PTR_W = 2;

  if (CORR_LIMIT < 1 || CORR_LIMIT > CORR_MAX) begin : g_check
    $error("crs_soft_queue: unsupported parameters");
  end

  // Below the default, the corrections above CORR_LIMIT are cleared in every
  // stored word and header masks are cut to the same bits. The bit count of a
  // header lies among the cleared corrections, so it is put back.
  function automatic crs_desc_t kept(input crs_desc_t desc);
    crs_desc_t     result;
    crs_hdr_desc_t header;
    result = desc;
    for (int unsigned corr = CORR_LIMIT; corr < CORR_MAX; corr++) begin
      result.corr[corr] = '0;
    end
    header = crs_hdr_desc_t'(result);
    header.corr_cnt = desc[HDR_BITS_MAX+:CNT_W];
    return crs_desc_t'(header);
  endfunction

  // The array holds the fields above the corrections, the kept corrections and, when they
  // do not reach it, the bit count of a header, so it is only as wide as CORR_LIMIT needs.
  localparam int unsigned CorrW = $bits(crs_corr_t);
  localparam int unsigned HeadW = DESC_USED_W - CORR_MAX * CorrW;
  localparam int unsigned KeptW = CORR_LIMIT * CorrW;
  localparam int unsigned CountW = (KeptW >= HDR_BITS_MAX + CNT_W) ? 0 : CNT_W;
  localparam int unsigned StoreW = HeadW + CountW + KeptW;

  // verilator lint_off UNUSEDSIGNAL
  // a kept word is zero in the corrections left out
  function automatic logic [StoreW-1:0] stored(input crs_desc_t desc);
    logic [StoreW-1:0] word;
    word = StoreW'(desc[KeptW-1:0]);
    word[StoreW-1-:HeadW] = desc[DESC_USED_W-1-:HeadW];
    if (CountW != 0) begin
      word[KeptW+:CNT_W] = desc[HDR_BITS_MAX+:CNT_W];
    end
    return word;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic crs_desc_t loaded(input logic [StoreW-1:0] word);
    crs_desc_t desc;
    desc = crs_desc_t'(word[KeptW-1:0]);
    desc[DESC_USED_W-1-:HeadW] = word[StoreW-1-:HeadW];
    if (CountW != 0) begin
      desc[HDR_BITS_MAX+:CNT_W] = word[KeptW+:CNT_W];
    end
    return desc;
  endfunction

  // entry state
  logic       [    QUEUE_DEPTH-1:0]             live_q;
  logic       [    QUEUE_DEPTH-1:0]             pending_q;
  logic       [    QUEUE_DEPTH-1:0]             merged_q;
  logic       [    QUEUE_DEPTH-1:0][ ROW_W-1:0] start_row_q;
  logic       [    QUEUE_DEPTH-1:0][ ILV_W-1:0] ilv_q;
  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker only
  crs_kind_e  [    QUEUE_DEPTH-1:0]             kind_q;
  // verilator lint_on UNUSEDSIGNAL

  logic                                         alloc;
  logic                                         hard_hold_valid_q;
  logic       [         QIDX_W-1:0]             hard_hold_entry_q;
  crs_desc_t                                    hard_hold_desc_q;
  logic       [HARD_FIFO_DEPTH-1:0][QIDX_W-1:0] hard_fifo_entry_q;
  crs_desc_t  [HARD_FIFO_DEPTH-1:0]             hard_fifo_desc_q;
  logic       [HARD_FIFO_PTR_W-1:0]             hard_fifo_wr_q;
  logic       [HARD_FIFO_PTR_W-1:0]             hard_fifo_rd_q;
  logic       [  HARD_FIFO_PTR_W:0]             hard_fifo_count_q;
  logic                                         merge_hold_valid_q;
  crs_merge_t                                   merge_hold_q;
  logic                                         fetch_valid_s1;
  logic       [         QIDX_W-1:0]             fetch_entry_s1;
  logic                                         hard_skip;
  logic                                         hard_go;
  logic                                         hard_leave;
  logic                                         merge_dead;
  logic                                         merge_go;
  logic                                         merge_leave;
  logic                                         hdr_hold_valid_q;
  crs_merge_t                                   hdr_hold_q;
  logic                                         hdr_dead;
  logic                                         hdr_go;
  logic                                         hdr_leave;

  // a block takes I consecutive entries, a header one
  logic       [          ILV_W-1:0]             alloc_ilv;
  logic       [        ILV_MAX-1:0]             alloc_slot;
  logic       [        ILV_MAX-1:0][QIDX_W-1:0] alloc_entry;

  assign alloc = front_queue_marks_q.eop && !front_queue_marks_q.eop_overrun;
  assign alloc_ilv = (front_queue_marks_q.eop_kind == KIND_HEADER) ? '0 :
      front_queue_marks_q.eop_prof.ilv;

  always_comb begin
    for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
      alloc_slot[slot]  = alloc && ((ILV_MAX + 1)'(slot) < ilv_depth(alloc_ilv));
      alloc_entry[slot] = front_queue_marks_q.eop_entry + QIDX_W'(slot);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      if (out_queue_fetch_valid) begin
        live_q[out_queue_fetch_entry] <= 1'b0;
      end
      for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
        if (alloc_slot[slot]) begin
          live_q[alloc_entry[slot]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      if (soft_queue_claim_valid_q) begin
        pending_q[soft_queue_claim_entry_q] <= 1'b1;
      end
      if (hdr_queue_claim_valid_q) begin
        pending_q[hdr_queue_claim_entry_q] <= 1'b1;
      end
      for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
        if (alloc_slot[slot]) begin
          pending_q[alloc_entry[slot]] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merged_q <= '0;
    end else begin
      if (merge_go) begin
        merged_q[merge_hold_q.entry] <= 1'b1;
      end
      if (hdr_go) begin
        merged_q[hdr_hold_q.entry] <= 1'b1;
      end
      for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
        if (alloc_slot[slot]) begin
          merged_q[alloc_entry[slot]] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < ILV_MAX; slot++) begin
      if (alloc_slot[slot]) begin
        start_row_q[alloc_entry[slot]] <= front_queue_marks_q.eop_start_row;
        kind_q[alloc_entry[slot]]      <= front_queue_marks_q.eop_kind;
        ilv_q[alloc_entry[slot]]       <= alloc_ilv;
      end
    end
  end

  // probe window
  // The live bit, start row and depth of the last probed entry and of the two
  // above it are kept in flops and moved along with the probe, so the probe
  // entry drives no array select. The probe entry must start at 0 after rst_n
  // and move up by one at most each cycle.
  logic [       2:0][QIDX_W-1:0] probe_entry;
  logic [       2:0]             probe_live_s0;
  logic [       2:0][ ROW_W-1:0] probe_start_row_s0;
  logic [       2:0][ ILV_W-1:0] probe_ilv_s0;
  logic [       2:0]             probe_live_d;
  logic [       2:0][ ROW_W-1:0] probe_start_row_d;
  logic [       2:0][ ILV_W-1:0] probe_ilv_d;
  logic [QIDX_W-1:0]             probe_base_q;
  logic [QIDX_W-1:0]             probe_far_q;
  logic [       2:0]             probe_live_q;
  logic [       2:0][ ROW_W-1:0] probe_start_row_q;
  logic [       2:0][ ILV_W-1:0] probe_ilv_q;
  logic                          probe_step;

  assign probe_step = (out_queue_probe_entry != probe_base_q);

  // window moved to the probe entry
  assign probe_live_s0[0] = probe_step ? probe_live_q[1] : probe_live_q[0];
  assign probe_live_s0[1] = probe_step ? probe_live_q[2] : probe_live_q[1];
  assign probe_live_s0[2] = probe_step ? live_q[probe_far_q] : probe_live_q[2];
  assign probe_start_row_s0[0] = probe_step ? probe_start_row_q[1] : probe_start_row_q[0];
  assign probe_start_row_s0[1] = probe_step ? probe_start_row_q[2] : probe_start_row_q[1];
  assign probe_start_row_s0[2] = probe_step ? start_row_q[probe_far_q] : probe_start_row_q[2];
  assign probe_ilv_s0[0] = probe_step ? probe_ilv_q[1] : probe_ilv_q[0];
  assign probe_ilv_s0[1] = probe_step ? probe_ilv_q[2] : probe_ilv_q[1];
  assign probe_ilv_s0[2] = probe_step ? ilv_q[probe_far_q] : probe_ilv_q[2];

  assign queue_out_probe_live = probe_live_s0[1:0];
  assign queue_out_probe_start_row = probe_start_row_s0[1:0];
  assign queue_out_probe_ilv = probe_ilv_s0[1:0];

  // this cycle's allocation and fetch
  always_comb begin
    for (int unsigned slot = 0; slot < 3; slot++) begin
      probe_entry[slot] = out_queue_probe_entry + QIDX_W'(slot);
      probe_live_d[slot] = probe_live_s0[slot] &&
          !(out_queue_fetch_valid && (out_queue_fetch_entry == probe_entry[slot]));
      probe_start_row_d[slot] = probe_start_row_s0[slot];
      probe_ilv_d[slot] = probe_ilv_s0[slot];
      for (int unsigned cw = 0; cw < ILV_MAX; cw++) begin
        if (alloc_slot[cw] && (alloc_entry[cw] == probe_entry[slot])) begin
          probe_live_d[slot] = 1'b1;
          probe_start_row_d[slot] = front_queue_marks_q.eop_start_row;
          probe_ilv_d[slot] = alloc_ilv;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_base_q <= '0;
      probe_far_q  <= QIDX_W'(3);
      probe_live_q <= '0;
    end else begin
      probe_base_q <= out_queue_probe_entry;
      probe_far_q  <= out_queue_probe_entry + QIDX_W'(3);
      probe_live_q <= probe_live_d;
    end
  end

  always_ff @(posedge clk) begin
    probe_start_row_q <= probe_start_row_d;
    probe_ilv_q       <= probe_ilv_d;
  end

  // port arbitration, fetch first, then hard writes, then merges, header results last
  // A merge checks the live bit when it reaches the port, so a fetch sampled at
  // the same edge as the merge, or at any edge before its write, drops it. A
  // hard result that finds the entry already merged is discarded, so the soft
  // result is never overwritten.
  assign hard_skip = hard_hold_valid_q && merged_q[hard_hold_entry_q];
  assign hard_go = hard_hold_valid_q && !hard_skip && !fetch_valid_s1;
  assign hard_leave = hard_go || hard_skip;
  assign merge_dead = merge_hold_valid_q && !live_q[merge_hold_q.entry];
  assign merge_go = merge_hold_valid_q && !merge_dead && !fetch_valid_s1 && !hard_go;
  assign merge_leave = merge_go || merge_dead;
  assign hdr_dead = hdr_hold_valid_q && !live_q[hdr_hold_q.entry];
  assign hdr_go = hdr_hold_valid_q && !hdr_dead && !fetch_valid_s1 && !hard_go && !merge_go;
  assign hdr_leave = hdr_go || hdr_dead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_hold_valid_q <= 1'b0;
      hdr_hold_valid_q   <= 1'b0;
    end else begin
      merge_hold_valid_q <= soft_queue_merge_valid_q || (merge_hold_valid_q && !merge_leave);
      hdr_hold_valid_q   <= hdr_queue_merge_valid_q || (hdr_hold_valid_q && !hdr_leave);
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_queue_merge_valid_q) begin
      hdr_hold_q <= '{entry: hdr_queue_merge_q.entry, desc: kept(hdr_queue_merge_q.desc)};
    end
  end

  // hard result fifo
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hard_fifo_wr_q    <= '0;
      hard_fifo_rd_q    <= '0;
      hard_fifo_count_q <= '0;
    end else begin
      if (chien_queue_wr_valid_q) begin
        hard_fifo_wr_q <= hard_fifo_wr_q + 1'b1;
      end
      if (hard_leave) begin
        hard_fifo_rd_q <= hard_fifo_rd_q + 1'b1;
      end
      if (chien_queue_wr_valid_q && !hard_leave) begin
        hard_fifo_count_q <= hard_fifo_count_q + 1'b1;
      end else if (!chien_queue_wr_valid_q && hard_leave) begin
        hard_fifo_count_q <= hard_fifo_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chien_queue_wr_valid_q) begin
      hard_fifo_entry_q[hard_fifo_wr_q] <= chien_queue_wr_entry_q;
      hard_fifo_desc_q[hard_fifo_wr_q]  <= kept(chien_queue_wr_desc_q);
    end
  end

  assign hard_hold_valid_q = (hard_fifo_count_q != '0);
  assign hard_hold_entry_q = hard_fifo_entry_q[hard_fifo_rd_q];
  assign hard_hold_desc_q  = hard_fifo_desc_q[hard_fifo_rd_q];

  always_ff @(posedge clk) begin
    if (soft_queue_merge_valid_q) begin
      merge_hold_q <= '{entry: soft_queue_merge_q.entry, desc: kept(soft_queue_merge_q.desc)};
    end
  end

  // merge answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_soft_merge_ack_q  <= 1'b0;
      queue_soft_merge_drop_q <= 1'b0;
      queue_hdr_merge_ack_q   <= 1'b0;
      queue_hdr_merge_drop_q  <= 1'b0;
    end else begin
      queue_soft_merge_ack_q  <= merge_go;
      queue_soft_merge_drop_q <= merge_dead;
      queue_hdr_merge_ack_q   <= hdr_go;
      queue_hdr_merge_drop_q  <= hdr_dead;
    end
  end

  // descriptor array
  logic                   ram_en;
  logic                   ram_we;
  logic      [QIDX_W-1:0] ram_addr;
  logic      [StoreW-1:0] ram_wdata;
  logic      [StoreW-1:0] ram_rdata;
  crs_desc_t              write_desc;

  always_comb begin
    if (hard_go) begin
      write_desc = hard_hold_desc_q;
    end else if (merge_go) begin
      write_desc = merge_hold_q.desc;
    end else begin
      write_desc = hdr_hold_q.desc;
    end
  end

  assign ram_en = fetch_valid_s1 || hard_go || merge_go || hdr_go;
  assign ram_we = !fetch_valid_s1;
  assign ram_wdata = stored(write_desc);

  always_comb begin
    if (fetch_valid_s1) begin
      ram_addr = fetch_entry_s1;
    end else if (hard_go) begin
      ram_addr = hard_hold_entry_q;
    end else if (merge_go) begin
      ram_addr = merge_hold_q.entry;
    end else begin
      ram_addr = hdr_hold_q.entry;
    end
  end

  crs_ram_sp #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(StoreW)
  ) u_desc_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // fetch pipeline
  // The read waits one cycle in stage 1 so that the port request comes from
  // a flop. Timeout is taken after the fetch edge, when a merge written at that
  // edge is already visible.
  logic fetch_timeout_s1;
  logic fetch_valid_s2;
  logic fetch_timeout_s2;

  assign fetch_timeout_s1 = pending_q[fetch_entry_s1] && !merged_q[fetch_entry_s1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_s1            <= 1'b0;
      fetch_valid_s2            <= 1'b0;
      fetch_timeout_s2          <= 1'b0;
      queue_out_fetch_valid_q   <= 1'b0;
      queue_out_fetch_timeout_q <= 1'b0;
    end else begin
      fetch_valid_s1            <= out_queue_fetch_valid;
      fetch_valid_s2            <= fetch_valid_s1;
      fetch_timeout_s2          <= fetch_valid_s1 && fetch_timeout_s1;
      queue_out_fetch_valid_q   <= fetch_valid_s2;
      queue_out_fetch_timeout_q <= fetch_timeout_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (out_queue_fetch_valid) begin
      fetch_entry_s1 <= out_queue_fetch_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_valid_s2) begin
      queue_out_fetch_desc_q <= kept(loaded(ram_rdata));
    end
  end

endmodule
