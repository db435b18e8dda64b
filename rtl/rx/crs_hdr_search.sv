module crs_hdr_search
  import crs_pkg::*;
#(
    parameter int unsigned CONTEXTS = HDR_SEQ_MAX,
    parameter int unsigned ROWS     = HDR_ROWS_MAX,
    parameter int unsigned BITS     = HDR_BITS_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic [ HDR_BIT_W-1:0]                  info_bits,
    input logic [      ROWS-1:0]                  parity_mask,
    input logic [   HDR_M_W-1:0]                  m,
    input logic [           7:0][HDR_ENTRY_W-1:0] metric,
    input logic [  HDR_DT_W-1:0]                  delta_t,
    input logic [HDR_BIAS_W-1:0]                  bias,
    input logic [  CONTEXTS-1:0][HDR_LIMIT_W-1:0] limit,
    input logic [HDR_STEP_W-1:0]                  step_limit,
    input logic [ HDR_SEQ_W-1:0]                  seqs,
    input logic [      ROWS-1:0][       BITS-1:0] h_rows,

    input logic                                           load_valid,
    input logic                                           load_parity,
    input logic [CONTEXTS-1:0][HDR_M_MAX-1:0]             load_hard,
    input logic [CONTEXTS-1:0][HDR_M_MAX-1:0][CONF_W-1:0] load_conf,

    input  logic start,
    input  logic abandon,
    output logic end_q,

    output logic [   CONTEXTS-1:0]                   valid_q,
    output logic [   CONTEXTS-1:0]                   found_q,
    output logic [   CONTEXTS-1:0][HDR_METRIC_W-1:0] best_q,
    output logic [   CONTEXTS-1:0][        BITS-1:0] best_taken_q,
    output logic [   CONTEXTS-1:0][        ROWS-1:0] best_state_q,
    output logic [   CONTEXTS-1:0][        ROWS-1:0] parity_hard_q,
    output logic [   CONTEXTS-1:0][ HDR_LIMIT_W-1:0] ext_q,
    output logic [   CONTEXTS-1:0][  HDR_STEP_W-1:0] steps_q,
    output logic [HDR_GRANT_W-1:0]                   granted_q,
    output logic [ HDR_STEP_W-1:0]                   cycles_q
);

  localparam int unsigned Seqs = CONTEXTS;
  localparam logic [HDR_GRANT_W-1:0] GlobalLimit = HDR_GRANT_W'(HDR_EXT_LIMIT);

  logic            searching_q;
  logic            run;
  logic            ended;
  logic [Seqs-1:0] done;
  logic [Seqs-1:0] request;
  logic [Seqs-1:0] grant;
  logic            spent;

  if (CONTEXTS < 1 || CONTEXTS > HDR_SEQ_MAX || ROWS > HDR_ROWS_MAX ||
      BITS > HDR_BITS_MAX) begin : g_check
    $error("crs_hdr_search: unsupported parameters");
  end

  // contexts
  for (genvar seq = 0; seq < CONTEXTS; seq++) begin : g_ctx
    // verilator lint_off PINCONNECTEMPTY
    // the request gated by run is for the context's own checks
    crs_hdr_ctx #(
        .ROWS(ROWS),
        .BITS(BITS)
    ) u_ctx (
        .clk          (clk),
        .rst_n        (rst_n),
        .info_bits    (info_bits),
        .parity_mask  (parity_mask),
        .m            (m),
        .metric       (metric),
        .delta_t      (delta_t),
        .bias         (bias),
        .limit        (limit[seq]),
        .step_limit   (step_limit),
        .h_rows       (h_rows),
        .load_valid   (load_valid),
        .load_parity  (load_parity),
        .load_hard    (load_hard[seq]),
        .load_conf    (load_conf[seq]),
        .start        (start),
        .enable       (HDR_SEQ_W'(seq) < seqs),
        .run          (run),
        .ext_want_d   (request[seq]),
        .ext_req_d    (),
        .ext_grant    (grant[seq]),
        .stop_all     (spent),
        .done_q       (done[seq]),
        .valid_q      (valid_q[seq]),
        .found_q      (found_q[seq]),
        .best_q       (best_q[seq]),
        .best_taken_q (best_taken_q[seq]),
        .best_state_q (best_state_q[seq]),
        .parity_hard_q(parity_hard_q[seq]),
        .ext_q        (ext_q[seq]),
        .steps_q      (steps_q[seq])
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  // global extension count, granted in sequence order
  // A request is granted while fewer earlier requests than the room left under the limit
  // came in this cycle. The room is clipped to the context count, so the grants need
  // only a prefix count of the requests instead of a chain of 13-bit increments. The
  // requests are taken before run, which gates every context alike, and the grants,
  // the stop and the count are used only while the search runs.
  localparam int unsigned CountW = $clog2(Seqs + 1);

  logic [HDR_GRANT_W-1:0]             room_full;
  logic [     CountW-1:0]             room;
  logic [       Seqs-1:0][CountW-1:0] prefix;
  logic [     CountW-1:0]             requests;
  logic [HDR_GRANT_W-1:0]             granted_d;

  assign room_full = GlobalLimit - granted_q;
  assign room = (room_full > HDR_GRANT_W'(Seqs)) ? CountW'(Seqs) : CountW'(room_full);

  // inclusive prefix count, in log2(Seqs) levels
  always_comb begin
    for (int unsigned seq = 0; seq < Seqs; seq++) begin
      prefix[seq] = CountW'(request[seq]);
    end
    for (int unsigned span = 1; span < Seqs; span = span * 2) begin
      for (int seq = Seqs - 1; seq >= int'(span); seq--) begin
        prefix[seq] = prefix[seq] + prefix[seq-span];
      end
    end
  end

  assign grant[0] = room != '0;
  for (genvar seq = 1; seq < Seqs; seq++) begin : g_grant
    assign grant[seq] = prefix[seq-1] < room;
  end

  assign requests = prefix[Seqs-1];
  assign spent    = requests > room;

  // next count, chosen late
  // Both outcomes are formed beside the requests, so the requests of the cycle pass a
  // 6-bit add and two selects instead of the full 13-bit carry.
  localparam int unsigned HighW = HDR_GRANT_W - CountW;

  logic [HDR_GRANT_W-1:0] granted_spent;
  logic [HDR_GRANT_W-1:0] granted_sum;
  logic [       CountW:0] low_sum;
  logic [      HighW-1:0] high;
  logic [      HighW-1:0] high_carry;

  assign granted_spent = granted_q + HDR_GRANT_W'(room);
  assign high = granted_q[HDR_GRANT_W-1:CountW];
  assign high_carry = high + 1'b1;
  assign low_sum = {1'b0, granted_q[CountW-1:0]} + {1'b0, requests};
  assign granted_sum = {low_sum[CountW] ? high_carry : high, low_sum[CountW-1:0]};
  assign granted_d = spent ? granted_spent : granted_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= '0;
    end else if (start) begin
      granted_q <= '0;
    end else if (run) begin
      granted_q <= granted_d;
    end
  end

  // scan in rank order: a valid context ends the search unless a running one comes first
  logic scan_open;

  always_comb begin
    ended     = 1'b1;
    scan_open = 1'b1;
    for (int unsigned seq = 0; seq < Seqs; seq++) begin
      if (scan_open && (valid_q[seq] || !done[seq])) begin
        scan_open = 1'b0;
        ended     = valid_q[seq];
      end
    end
  end

  assign run = searching_q && !ended && !abandon;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      searching_q <= 1'b0;
      end_q       <= 1'b0;
      cycles_q    <= '0;
    end else if (start) begin
      searching_q <= 1'b1;
      end_q       <= 1'b0;
      cycles_q    <= '0;
    end else begin
      end_q <= searching_q && ended && !abandon;
      if (searching_q && (ended || abandon)) begin
        searching_q <= 1'b0;
      end
      if (run) begin
        cycles_q <= cycles_q + 1'b1;
      end
    end
  end

endmodule
