module crs_ers_queue
  import crs_pkg::*;
#(
    parameter int unsigned GF_M      = 10,
    parameter int unsigned PAR       = 32,
    parameter int unsigned ILV_LIMIT = ILV_MAX,
    parameter int unsigned SYN_DELAY = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                              in_syn_valid,
    input logic          [PAR-1:0][GF_M-1:0] in_syn,
    input crs_hard_ctx_t                     in_syn_ctx,

    input logic                         in_runs_valid,
    input logic           [  ILV_W-1:0] in_runs_ilv,
    input crs_ers_count_t [ILV_MAX-1:0] in_runs_cw,

    output logic                             out_valid_q,
    output logic         [PAR-1:0][GF_M-1:0] out_syn_q,
    output crs_ers_in_t                      out_ers_q,
    output crs_ers_ctx_t                     out_ctx_q
);

  // The runs of a block leave RunsLag cycles after its end row and a syndrome set at least
  // SYN_LATENCY after it, and every set leaves within SYN_LATENCY + CW_MIN_CYCLES (I - 1) of its
  // end row. A block of I codewords spans at least CW_MIN_CYCLES I rows, so the codewords that
  // wait for their sets fit in Waiting entries.
  localparam int unsigned RunsLag = 7;
  localparam int unsigned Waiting = ILV_LIMIT + 1 +
      (SYN_LATENCY + CW_MIN_CYCLES * (ILV_LIMIT - 1) + SYN_DELAY - RunsLag) / CW_MIN_CYCLES;
  localparam int unsigned AddrW = $clog2(Waiting);
  localparam int unsigned Depth = 1 << AddrW;

  if (SYN_DELAY < 2 || SYN_DELAY >= CW_MIN_CYCLES || ILV_LIMIT < 1 || ILV_LIMIT > ILV_MAX
      || SYN_LATENCY + SYN_DELAY <= RunsLag) begin : g_param_check
    $error("crs_ers_queue: unsupported SYN_DELAY or ILV_LIMIT");
  end

  // syndrome set held until its runs are in the queue
  logic          [SYN_DELAY-1:0]           hold_valid_q;
  logic          [      PAR-1:0][GF_M-1:0] hold_syn_q;
  crs_hard_ctx_t                           hold_ctx_q;
  logic                                    pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= '0;
    end else begin
      hold_valid_q <= SYN_DELAY'({hold_valid_q, in_syn_valid});
    end
  end

  // sets arrive at least CW_MIN_CYCLES apart, so one register holds them
  always_ff @(posedge clk) begin
    if (in_syn_valid) begin
      hold_syn_q <= in_syn;
      hold_ctx_q <= in_syn_ctx;
    end
  end

  assign pop = hold_valid_q[SYN_DELAY-1];

  // runs, codeword 0 of a block first
  crs_ers_count_t             queue_cw_q [Depth];
  logic           [  AddrW:0] queue_wr_q;
  logic           [  AddrW:0] queue_rd_q;
  logic           [ILV_MAX:0] push_count;

  assign push_count = in_runs_valid ? ilv_depth(in_runs_ilv) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_q <= '0;
      queue_rd_q <= '0;
    end else begin
      if (in_runs_valid) begin
        queue_wr_q <= queue_wr_q + (AddrW + 1)'(push_count);
      end
      if (pop) begin
        queue_rd_q <= queue_rd_q + (AddrW + 1)'(1);
      end
    end
  end

  // entry e takes codeword e - wr of the block
  for (genvar entry = 0; entry < Depth; entry++) begin : g_entry
    logic [AddrW-1:0] slot;

    assign slot = AddrW'(entry) - queue_wr_q[AddrW-1:0];

    always_ff @(posedge clk) begin
      if (in_runs_valid && (ILV_MAX + 1)'(slot) < push_count) begin
        queue_cw_q[entry] <= in_runs_cw[ILV_W'(slot)];
      end
    end
  end

  // use rule
  // the entry is read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  crs_ers_count_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  crs_ers_flags_t head_flags;
  crs_ers_t       head_ers;

  assign head = queue_cw_q[queue_rd_q[AddrW-1:0]];

  always_comb begin
    head_flags.used = (head.ers.rho != '0) && (head.ers.rho <= hold_ctx_q.prof.ers_max)
        && (32'(head.run_cnt) <= ERS_RUNS);
    head_flags.drop = (head.ers.rho != '0) && !head_flags.used;
    head_ers = head_flags.used ? head.ers : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      out_syn_q <= hold_syn_q;
      out_ers_q <= '{
          n: hold_ctx_q.prof.n,
          t: hold_ctx_q.prof.t,
          used: head_flags.used,
          ers: head_ers
      };
      out_ctx_q <= '{hard: hold_ctx_q, flags: head_flags, ers: head_ers};
    end
  end

endmodule
