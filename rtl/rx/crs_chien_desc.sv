module crs_chien_desc
  import crs_pkg::*;
#(
    parameter int unsigned GF_M    = 10,
    parameter int unsigned T_LIMIT = T_MAX,
    parameter int unsigned POINTS  = 3,
    // codewords between their end strobe and their errata flags
    parameter int unsigned DEPTH   = 32
) (
    input logic clk,
    input logic rst_n,

    input logic              in_end_valid,
    input logic [QIDX_W-1:0] in_end_entry,
    input logic              in_end_fail,

    input logic [POINTS-1:0]           in_valid,
    input logic [POINTS-1:0][ N_W-1:0] in_offset,
    input logic [POINTS-1:0][GF_M-1:0] in_value,

    input logic                          in_cw_valid,
    input crs_errata_fail_t              in_cw_fail,
    input crs_ers_flags_t                in_cw_flags,
    input crs_profile_t                  in_cw_prof,
    // verilator lint_off UNUSEDSIGNAL
    // the entry that travels with the polynomials is compared by the bound checker only
    input logic             [QIDX_W-1:0] in_cw_entry,
    // verilator lint_on UNUSEDSIGNAL

    output logic                   out_valid_q,
    output logic      [QIDX_W-1:0] out_entry_q,
    output crs_desc_t              out_desc_q
);

  localparam int unsigned Slots = 2 * T_LIMIT;
  localparam int unsigned PtrW = $clog2(DEPTH);

  if (Slots > CORR_MAX || (DEPTH & (DEPTH - 1)) != 0) begin : g_param_check
    $error("crs_chien_desc: 2 T_LIMIT must fit CORR_MAX and DEPTH must be a power of two");
  end

  typedef struct packed {
    logic [QIDX_W-1:0] entry;
    logic              fail;
  } search_t;

  // outcome of the root search by codeword, in codeword order
  search_t [DEPTH-1:0] search_q;
  logic [PtrW-1:0] search_wr_q;
  logic [PtrW-1:0] search_rd_q;
  logic [PtrW:0] search_count_q;
  search_t search_head;

  assign search_head = search_q[search_rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_wr_q    <= '0;
      search_rd_q    <= '0;
      search_count_q <= '0;
    end else begin
      search_wr_q <= search_wr_q + PtrW'(in_end_valid);
      search_rd_q <= search_rd_q + PtrW'(in_cw_valid);
      search_count_q <= search_count_q + (PtrW + 1)'(in_end_valid) - (PtrW + 1)'(in_cw_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (in_end_valid) begin
      search_q[search_wr_q] <= '{entry: in_end_entry, fail: in_end_fail};
    end
  end

  // nonzero values appended in arrival order, the codeword's last ones with its flags
  crs_corr_t [Slots-1:0] corr_q;
  logic [CORR_CNT_W-1:0] count_q;
  crs_corr_t [Slots-1:0] corr_next;
  logic [CORR_CNT_W-1:0] count_next;

  always_comb begin
    logic [CORR_CNT_W-1:0] position;
    corr_next = corr_q;
    position  = count_q;
    for (int unsigned point = 0; point < POINTS; point++) begin
      if (in_valid[point] && (in_value[point] != '0)) begin
        for (int unsigned slot = 0; slot < Slots; slot++) begin
          if (position == CORR_CNT_W'(slot)) begin
            corr_next[slot] = '{offset: in_offset[point], value: SYM_W_MAX'(in_value[point])};
          end
        end
        position = position + CORR_CNT_W'(1);
      end
    end
    count_next = position;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= in_cw_valid ? '0 : count_next;
    end
  end

  always_ff @(posedge clk) begin
    if (|in_valid) begin
      corr_q <= corr_next;
    end
  end

  // queue write, at most every other cycle as the errata flags leave
  logic      fail;
  crs_desc_t desc;

  assign fail = search_head.fail || (in_cw_fail != '0);

  always_comb begin
    desc = '0;
    desc.prof = in_cw_prof;
    desc.fail = fail;
    desc.ers = in_cw_flags;
    if (!fail) begin
      desc.ncorr = count_next;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (CORR_CNT_W'(slot) < count_next) begin
          desc.corr[slot] = corr_next[slot];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= in_cw_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_cw_valid) begin
      out_entry_q <= search_head.entry;
      out_desc_q  <= desc;
    end
  end

endmodule
