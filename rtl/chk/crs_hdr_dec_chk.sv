module crs_hdr_dec_chk
  import crs_pkg::*;
#(
    parameter int unsigned DEADLINE = 990,
    parameter int unsigned CONTEXTS = HDR_SEQ_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic                                    end_row,
    input logic                                    take,
    input logic                                    hdr_queue_claim_valid_q,
    input logic                                    hdr_queue_merge_valid_q,
    input logic                                    search_start,
    input logic                                    search_end,
    input logic                                    abandon,
    input logic [HDR_GRANT_W-1:0]                  granted,
    input logic [   CONTEXTS-1:0][HDR_LIMIT_W-1:0] ctx_ext,
    input logic [ HDR_STEP_W-1:0]                  search_cycles,
    input logic [ HDR_STEP_W-1:0]                  step_limit,
    input logic [  HDR_SEQ_W-1:0]                  seqs,
    input logic                                    rank_done,
    input logic                                    load_done,
    input logic                                    result_done
);

  // The first evaluation in Verilator can show a clock edge at time zero on the random initial
  // values, before the testbench drives any pin, so checks start after a reset seen later.
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    if (!rst_n && ($realtime > 0)) reset_seen <= 1'b1;
  end

  localparam int unsigned AgeW = $clog2(DEADLINE + 2);

  logic            busy_q;
  logic [AgeW-1:0] age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      age_q  <= '0;
    end else begin
      if (take) begin
        busy_q <= 1'b1;
        age_q  <= '0;
      end else if (busy_q && (age_q != '1)) begin
        age_q <= age_q + 1'b1;
      end
      // the decoder can take the next header in the cycle that posts the result
      if ((hdr_queue_merge_valid_q || abandon) && !take) begin
        busy_q <= 1'b0;
      end
    end
  end

  // every header end is claimed in the next cycle
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      end_row |=> hdr_queue_claim_valid_q)
  else $error("header end without a claim");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      hdr_queue_claim_valid_q |-> $past(
      end_row
  ))
  else $error("claim without a header end");

  // one header at a time, and its result leaves before the deadline
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      take |-> !busy_q || hdr_queue_merge_valid_q)
  else $error("header taken while another is in flight");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      hdr_queue_merge_valid_q |-> busy_q && (32'(age_q) + 2 <= DEADLINE))
  else $error("result %0d cycles after the header end, deadline %0d", age_q + 2, DEADLINE);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      hdr_queue_merge_valid_q && !take |=> !busy_q)
  else $error("result did not free the decoder");

  // global count against the extensions of the cycle
  // The cycle of a start and the one after it are left out, because the start
  // clears the global count and every context count.
  logic [   CONTEXTS-1:0][HDR_LIMIT_W-1:0] ctx_ext_q;
  logic [HDR_GRANT_W-1:0]                  granted_q;
  logic                                    counted_q;
  logic [HDR_GRANT_W-1:0]                  made;
  logic [   CONTEXTS-1:0]                  ext_step_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_ext_q <= '0;
      granted_q <= '0;
      counted_q <= 1'b0;
    end else begin
      ctx_ext_q <= ctx_ext;
      granted_q <= granted;
      counted_q <= !search_start;
    end
  end

  always_comb begin
    made = '0;
    for (int unsigned seq = 0; seq < CONTEXTS; seq++) begin
      made += HDR_GRANT_W'(ctx_ext[seq] != ctx_ext_q[seq]);
      ext_step_ok[seq] = (ctx_ext[seq] == ctx_ext_q[seq]) ||
          (ctx_ext[seq] == ctx_ext_q[seq] + 1'b1);
    end
  end

  a_ext_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) counted_q && !search_start |-> &ext_step_ok)
  else $error("a context count moved by more than one extension");

  a_granted_sum :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      counted_q && !search_start |-> granted == granted_q + made)
  else $error("global count %0d after %0d, with %0d extensions made", granted, granted_q, made);

  // the search stops within its limits
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      granted <= HDR_GRANT_W'(HDR_EXT_LIMIT))
  else $error("%0d extensions granted, limit %0d", granted, HDR_EXT_LIMIT);

  // the count holds after its search ends, and the bank limit can change before the next start
  logic [HDR_STEP_W-1:0] run_step_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_step_limit_q <= '1;
    end else if (search_start) begin
      run_step_limit_q <= step_limit;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) search_cycles <= run_step_limit_q)
  else $error("search ran %0d cycles, step limit %0d", search_cycles, run_step_limit_q);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      search_start |-> (seqs != '0) && (seqs <= HDR_SEQ_W'(HDR_SEQ_MAX)))
  else $error("search started with %0d sequences", seqs);

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      search_start |-> ##[1:HDR_STEP_MAX+1] (search_end || abandon || !busy_q))
  else $error("search did not end within the step limit");

  // stage handshakes come only while a header is in flight
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rank_done || load_done || search_end || result_done |-> busy_q)
  else $error("decoder stage finished without a header in flight");

  // cover points
  cp_hdr_global_limit :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      granted == HDR_GRANT_W'(HDR_EXT_LIMIT));

endmodule

bind crs_hdr_dec crs_hdr_dec_chk #(
    .DEADLINE(DEADLINE),
    .CONTEXTS(HDR_CONTEXTS)
) u_crs_hdr_dec_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .end_row                (end_row),
    .take                   (take),
    .hdr_queue_claim_valid_q(hdr_queue_claim_valid_q),
    .hdr_queue_merge_valid_q(hdr_queue_merge_valid_q),
    .search_start           (search_start),
    .search_end             (search_end),
    .abandon                (abandon),
    .granted                (granted),
    .ctx_ext                (ctx_ext),
    .search_cycles          (search_cycles),
    .step_limit             (desc_q.step_limit),
    .seqs                   (desc_q.seqs),
    .rank_done              (rank_done),
    .load_done              (load_done),
    .result_done            (result_done)
);
