module crs_chien_replay
  import crs_pkg::*;
#(
    parameter int unsigned BEAT_SYMS = 48,
    parameter int unsigned LATENCY   = HARD_LATENCY
) (
    input logic       clk,
    input logic       rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // only the payload marks and the lane bits of their indices are kept, and the ring needs
    // only the low row bits of a lookup
    input crs_marks_t in_marks,

    input  logic [ROW_W-1:0] in_lookup_row,
    // verilator lint_on UNUSEDSIGNAL
    output logic [IDX_W-1:0] out_lookup_sop_idx_d,

    output logic             out_valid_q,
    output logic             out_sop_q,
    output logic [IDX_W-1:0] out_sop_idx_q,
    output logic             out_eop_q,
    output logic [IDX_W-1:0] out_eop_idx_q,
    output logic             out_abort_q,
    output logic [ROW_W-1:0] out_row_q
);

  // The ring is indexed by the low row bits and holds the LATENCY rows up to the one
  // replayed, so a start-row lookup, which comes before the replay, still finds its row.
  localparam int unsigned RingW = $clog2(LATENCY);
  localparam int unsigned RingDepth = 1 << RingW;
  // a mark index is a lane of the row
  localparam int unsigned LaneW = $clog2(BEAT_SYMS);

  typedef struct packed {
    logic             valid;
    logic             sop;
    logic [LaneW-1:0] sop_idx;
    logic             eop;
    logic [LaneW-1:0] eop_idx;
    logic             aborted;
  } ring_flags_t;

  logic [RingDepth-1:0] ring_valid_q;
  logic [RingDepth-1:0] ring_sop_q;
  logic [RingDepth-1:0] ring_eop_q;
  logic [RingDepth-1:0] ring_abort_q;
  logic [RingDepth-1:0][LaneW-1:0] ring_sop_idx_q;
  logic [RingDepth-1:0][LaneW-1:0] ring_eop_idx_q;

  ring_flags_t in_flags;
  logic [RingW-1:0] wr_addr;
  logic [ROW_W-1:0] rd_row;
  logic [RingW-1:0] rd_addr;
  logic [RingW-1:0] lookup_addr;

  // payload marks only
  assign in_flags = '{
          valid: in_marks.valid,
          sop: in_marks.sop && (in_marks.sop_kind == KIND_PAYLOAD),
          sop_idx: in_marks.sop_idx[LaneW-1:0],
          eop: in_marks.eop && (in_marks.eop_kind == KIND_PAYLOAD),
          eop_idx: in_marks.eop_idx[LaneW-1:0],
          aborted: in_marks.abort && (in_marks.abort_kind == KIND_PAYLOAD)
      };

  // rows count every cycle, so the row LATENCY - 1 back was written LATENCY - 1 edges ago
  assign wr_addr = in_marks.row[RingW-1:0];
  assign rd_row = in_marks.row - ROW_W'(LATENCY - 1);
  assign rd_addr = rd_row[RingW-1:0];
  assign lookup_addr = in_lookup_row[RingW-1:0];

  // ring flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_valid_q <= '0;
      ring_sop_q   <= '0;
      ring_eop_q   <= '0;
      ring_abort_q <= '0;
    end else begin
      ring_valid_q[wr_addr] <= in_flags.valid;
      ring_sop_q[wr_addr]   <= in_flags.sop;
      ring_eop_q[wr_addr]   <= in_flags.eop;
      ring_abort_q[wr_addr] <= in_flags.aborted;
    end
  end

  // ring indices
  always_ff @(posedge clk) begin
    if (in_flags.sop) begin
      ring_sop_idx_q[wr_addr] <= in_flags.sop_idx;
    end
    if (in_flags.eop) begin
      ring_eop_idx_q[wr_addr] <= in_flags.eop_idx;
    end
  end

  // replay
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_sop_q   <= 1'b0;
      out_eop_q   <= 1'b0;
      out_abort_q <= 1'b0;
    end else begin
      out_valid_q <= ring_valid_q[rd_addr];
      out_sop_q   <= ring_sop_q[rd_addr];
      out_eop_q   <= ring_eop_q[rd_addr];
      out_abort_q <= ring_abort_q[rd_addr];
    end
  end

  always_ff @(posedge clk) begin
    if (ring_sop_q[rd_addr]) begin
      out_sop_idx_q <= IDX_W'(ring_sop_idx_q[rd_addr]);
    end
    if (ring_eop_q[rd_addr]) begin
      out_eop_idx_q <= IDX_W'(ring_eop_idx_q[rd_addr]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_row_q <= '0;
    end else begin
      out_row_q <= rd_row;
    end
  end

  // start-row lookup
  assign out_lookup_sop_idx_d = IDX_W'(ring_sop_idx_q[lookup_addr]);

endmodule
