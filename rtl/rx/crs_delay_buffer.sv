module crs_delay_buffer
  import crs_pkg::*;
#(
    parameter  int unsigned GF_M      = 10,
    parameter  int unsigned BEAT_SYMS = 48,
    parameter  int unsigned LATENCY   = DELAY_BUF_LATENCY,
    localparam int unsigned SymsW     = BEAT_SYMS * GF_M,
    localparam int unsigned ConfW     = BEAT_SYMS * CONF_W
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // end context and abort details are not stored
    input crs_marks_t             front_delay_marks_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic       [SymsW-1:0] front_delay_hard_q,
    input logic       [ConfW-1:0] front_delay_conf_q,

    output logic                      delay_out_valid_q,
    output logic          [ROW_W-1:0] delay_out_row_q,
    output crs_row_side_t             delay_out_side_q,
    output logic          [SymsW-1:0] delay_out_hard_q,

    input  logic                                 chase_delay_rd_valid,
    // verilator lint_off UNUSEDSIGNAL
    // a read returns the whole pair, so the row's low bit is not needed
    input  logic          [ROW_W-1:0]            chase_delay_rd_row,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                 delay_chase_rd_ready_q,
    output logic                                 delay_chase_rd_valid_q,
    output logic          [      1:0][ConfW-1:0] delay_chase_rd_conf_q,
    output crs_row_side_t [      1:0]            delay_chase_rd_side_q
);

  localparam int unsigned Words = DELAY_CYCLES / 2;
  localparam int unsigned WordAddrW = ROW_W - 1;
  localparam int unsigned FillW = $clog2(LATENCY);
  localparam logic [FillW-1:0] FillDone = FillW'(LATENCY - 1);
  localparam logic [WordAddrW-1:0] ReadLead = WordAddrW'((LATENCY - 2) / 2);
  localparam logic [ROW_W-1:0] OutLag = ROW_W'(LATENCY - 1);

  typedef struct packed {
    logic [ROW_SIDE_SLOT_W-1:0] side;
    logic [SymsW-1:0]           hard;
  } hard_row_t;

  typedef struct packed {
    logic [ROW_SIDE_SLOT_W-1:0] side;
    logic [ConfW-1:0]           conf;
  } conf_row_t;

  typedef struct packed {
    hard_row_t odd;
    hard_row_t even;
  } hard_word_t;

  typedef struct packed {
    conf_row_t odd;
    conf_row_t even;
  } conf_word_t;

  localparam int unsigned HardWordW = $bits(hard_word_t);
  localparam int unsigned ConfWordW = $bits(conf_word_t);

  if (LATENCY % 2 != 0 || LATENCY < 4 || LATENCY > DELAY_CYCLES + 2) begin : g_latency_check
    $error("crs_delay_buffer: LATENCY must be even and from 4 to DELAY_CYCLES + 2");
  end

  if (ROW_SIDE_W > ROW_SIDE_SLOT_W) begin : g_side_check
    $error("crs_delay_buffer: crs_row_side_t does not fit its sideband slot");
  end

  // row sideband
  crs_row_side_t in_side;
  hard_row_t     in_hard_row;
  conf_row_t     in_conf_row;
  logic          in_odd;

  assign in_side = '{
          mark_err: front_delay_marks_q.mark_err,
          valid: front_delay_marks_q.valid,
          sop: front_delay_marks_q.sop,
          rej: front_delay_marks_q.rej,
          sop_idx: front_delay_marks_q.sop_idx,
          sop_kind: front_delay_marks_q.sop_kind,
          sop_tag: front_delay_marks_q.sop_prof.tag,
          sop_ilv: front_delay_marks_q.sop_prof.ilv,
          eop: front_delay_marks_q.eop,
          eop_idx: front_delay_marks_q.eop_idx,
          eop_overrun: front_delay_marks_q.eop_overrun,
          abort: front_delay_marks_q.abort
      };

  assign in_hard_row = '{side: ROW_SIDE_SLOT_W'(in_side), hard: front_delay_hard_q};
  assign in_conf_row = '{side: ROW_SIDE_SLOT_W'(in_side), conf: front_delay_conf_q};
  assign in_odd = front_delay_marks_q.row[0];

  // even row waits for its pair
  hard_row_t even_hard_s1;
  conf_row_t even_conf_s1;

  always_ff @(posedge clk) begin
    if (!in_odd) begin
      even_hard_s1 <= in_hard_row;
      even_conf_s1 <= in_conf_row;
    end
  end

  // hard array, written on odd rows and read on even rows
  // Both addresses and the output row number are taken from the input row
  // number, which advances every cycle, so a word is read back a fixed number
  // of rows after it was written.
  logic       [WordAddrW-1:0] read_word;
  logic       [    ROW_W-1:0] out_row;
  logic       [WordAddrW-1:0] hard_addr;
  hard_word_t                 hard_wdata;
  hard_word_t                 hard_rdata;

  assign read_word = front_delay_marks_q.row[ROW_W-1:1] - ReadLead;
  assign out_row = front_delay_marks_q.row - OutLag;
  assign hard_addr = in_odd ? front_delay_marks_q.row[ROW_W-1:1] : read_word;
  assign hard_wdata = '{odd: in_hard_row, even: even_hard_s1};

  crs_ram_sp #(
      .DEPTH(Words),
      .WIDTH(HardWordW)
  ) u_hard_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .we   (in_odd),
      .addr (hard_addr),
      .wdata(hard_wdata),
      .rdata(hard_rdata)
  );

  // confidence array
  // Odd rows write and even rows leave the port to the Chase engine. The ready
  // flag is the registered parity of the row, which advances every cycle, so it
  // is high exactly in the cycles whose row is even.
  conf_word_t                 conf_wdata;
  conf_word_t                 conf_rdata;
  logic                       chase_read;
  logic                       chase_read_s1;
  logic       [WordAddrW-1:0] conf_addr;

  assign conf_wdata = '{odd: in_conf_row, even: even_conf_s1};
  assign chase_read = chase_delay_rd_valid && delay_chase_rd_ready_q && !in_odd;
  assign conf_addr  = in_odd ? front_delay_marks_q.row[ROW_W-1:1] : chase_delay_rd_row[ROW_W-1:1];

  crs_ram_sp #(
      .DEPTH(Words),
      .WIDTH(ConfWordW)
  ) u_conf_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (in_odd || chase_read),
      .we   (in_odd),
      .addr (conf_addr),
      .wdata(conf_wdata),
      .rdata(conf_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_chase_rd_ready_q <= 1'b0;
      chase_read_s1          <= 1'b0;
      delay_chase_rd_valid_q <= 1'b0;
    end else begin
      delay_chase_rd_ready_q <= in_odd;
      chase_read_s1          <= chase_read;
      delay_chase_rd_valid_q <= chase_read_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (chase_read_s1) begin
      delay_chase_rd_conf_q[0] <= conf_rdata.even.conf;
      delay_chase_rd_conf_q[1] <= conf_rdata.odd.conf;
      delay_chase_rd_side_q[0] <= crs_row_side_t'(conf_rdata.even.side[ROW_SIDE_W-1:0]);
      delay_chase_rd_side_q[1] <= crs_row_side_t'(conf_rdata.odd.side[ROW_SIDE_W-1:0]);
    end
  end

  // rows written since reset
  logic [FillW-1:0] fill_q;
  logic             out_valid;

  assign out_valid = (fill_q == FillDone);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (!out_valid) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  // output row
  hard_row_t     out_hard_row;
  crs_row_side_t out_side;

  assign out_hard_row = out_row[0] ? hard_rdata.odd : hard_rdata.even;
  assign out_side = out_valid ? crs_row_side_t'(out_hard_row.side[ROW_SIDE_W-1:0]) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_out_valid_q <= 1'b0;
      delay_out_row_q   <= '0;
      delay_out_side_q  <= '0;
    end else begin
      delay_out_valid_q <= out_valid;
      delay_out_row_q   <= out_row;
      delay_out_side_q  <= out_side;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid) begin
      delay_out_hard_q <= out_hard_row.hard;
    end
  end

endmodule
