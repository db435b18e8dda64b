module crs_enc_insert
  import crs_pkg::*;
#(
    parameter  int unsigned GF_M      = 10,
    parameter  int unsigned BEAT_SYMS = 48,
    parameter  int unsigned DELAY     = 28,
    parameter  int unsigned LANES     = 4,
    parameter  int unsigned SETS      = 3,
    parameter  int unsigned PAR       = PAR_MAX,
    localparam int unsigned SymsW     = BEAT_SYMS * GF_M,
    localparam int unsigned SlotW     = $clog2(BEAT_SYMS + 1),
    localparam int unsigned DegW      = $clog2(PAR_MAX),
    localparam int unsigned ParW      = $clog2(ILV_MAX * PAR_MAX)
) (
    input logic clk,
    input logic rst_n,

    input logic                      frame_insert_valid_q,
    input logic          [SymsW-1:0] frame_insert_data_q,
    input crs_tx_tuser_t             frame_insert_user_q,
    input logic          [SlotW-1:0] frame_insert_par_lo_q,
    input logic          [SlotW-1:0] frame_insert_par_hi_q,
    input logic          [ ParW-1:0] frame_insert_par_top_q,
    input logic          [ILV_W-1:0] frame_insert_par_ilv_q,
    input logic                      frame_insert_par_last_q,

    output logic insert_frame_hold_q,

    input logic [LANES-1:0]           solve_insert_wr_valid_q,
    input logic [LANES-1:0][DegW-1:0] solve_insert_wr_deg_q,
    input logic [LANES-1:0][GF_M-1:0] solve_insert_wr_sym_q,
    input logic                       solve_insert_done_q,

    output logic                      m_axis_tx_tvalid,
    input  logic                      m_axis_tx_tready,
    output logic          [SymsW-1:0] m_axis_tx_tdata,
    output crs_tx_tuser_t             m_axis_tx_tuser
);

  localparam int unsigned Words = 2 ** $clog2(DELAY / 2 + 1);
  localparam int unsigned WordAddrW = $clog2(Words);
  localparam int unsigned StepW = WordAddrW + 1;
  // the macro mapping of crs_ram_sp takes whole macros of 256 words
  localparam int unsigned RamDepth = 256 * ((Words + 255) / 256);
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned FillW = $clog2(DELAY + 1);
  localparam int unsigned SetW = $clog2(SETS);
  localparam int unsigned SkidDepth = 2;
  localparam int unsigned SkidCntW = $clog2(SkidDepth + 1);

  typedef logic [BEAT_SYMS-1:0][GF_M-1:0] beat_t;
  typedef logic [PAR-1:0][GF_M-1:0] par_set_t;

  typedef struct packed {
    logic             valid;
    crs_tx_tuser_t    user;
    logic [SlotW-1:0] par_lo;
    logic [SlotW-1:0] par_hi;
    logic [ParW-1:0]  par_top;
    logic [ILV_W-1:0] par_ilv;
    logic             par_last;
    beat_t            data;
  } delay_beat_t;

  typedef struct packed {
    delay_beat_t odd;
    delay_beat_t even;
  } delay_word_t;

  if (DELAY % 2 != 0 || DELAY < 2) begin : g_delay_check
    $error("crs_enc_insert: DELAY must be even and at least 2");
  end

  logic adv;

  assign adv = !insert_frame_hold_q;

  // framed-beat delay line, bubbles included
  // Two beats a word: an even advance keeps its beat and reads, the odd
  // advance that follows writes the pair, so the one-port array sees one
  // access a cycle. A word is read back DELAY advances after its even beat.
  logic        [    StepW-1:0] dl_step_q;
  logic        [WordAddrW-1:0] dl_rd_addr;
  logic        [ RamAddrW-1:0] dl_addr;
  logic        [    FillW-1:0] dl_fill_q;
  logic                        dl_rd_ok_q;
  logic                        dl_rd_odd_q;
  logic                        dl_odd;
  delay_beat_t                 dl_wr_beat;
  delay_beat_t                 dl_even_s1;
  delay_word_t                 dl_wr_word;
  delay_word_t                 dl_ram_word;
  delay_beat_t                 dl_rd_word;

  assign dl_odd = dl_step_q[0];
  assign dl_rd_addr = dl_step_q[StepW-1:1] - WordAddrW'(DELAY / 2);
  assign dl_addr = RamAddrW'(dl_odd ? dl_step_q[StepW-1:1] : dl_rd_addr);
  assign dl_wr_beat = '{
          valid: frame_insert_valid_q,
          user: frame_insert_user_q,
          par_lo: frame_insert_par_lo_q,
          par_hi: frame_insert_par_hi_q,
          par_top: frame_insert_par_top_q,
          par_ilv: frame_insert_par_ilv_q,
          par_last: frame_insert_par_last_q,
          data: frame_insert_data_q
      };
  assign dl_wr_word = '{odd: dl_wr_beat, even: dl_even_s1};

  // even beat waits for its pair
  always_ff @(posedge clk) begin
    if (adv && !dl_odd) begin
      dl_even_s1 <= dl_wr_beat;
    end
  end

  crs_ram_sp #(
      .DEPTH(RamDepth),
      .WIDTH($bits(delay_word_t))
  ) u_delay_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (adv),
      .we   (dl_odd),
      .addr (dl_addr),
      .wdata(dl_wr_word),
      .rdata(dl_ram_word)
  );

  // rdata holds through the odd advance, which takes the odd beat
  assign dl_rd_word = dl_rd_odd_q ? dl_ram_word.odd : dl_ram_word.even;

  // words read before the line first fills are stale
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_step_q   <= '0;
      dl_fill_q   <= '0;
      dl_rd_ok_q  <= 1'b0;
      dl_rd_odd_q <= 1'b0;
    end else if (adv) begin
      dl_step_q   <= dl_step_q + 1'b1;
      dl_rd_ok_q  <= dl_fill_q == FillW'(DELAY);
      dl_rd_odd_q <= dl_odd;
      if (dl_fill_q != FillW'(DELAY)) dl_fill_q <= dl_fill_q + 1'b1;
    end
  end

  // parity sets in codeword order, the I sets of a block side by side
  par_set_t [SETS-1:0] set_sym_q;
  logic     [SetW-1:0] set_wr_q;
  logic     [SetW-1:0] set_rd_q;
  logic                set_pop;

  function automatic logic [SetW-1:0] set_add(input logic [SetW-1:0] ptr,
                                              input logic [ILV_W:0] step);
    logic [SetW:0] sum;
    sum = (SetW + 1)'(ptr) + (SetW + 1)'(step);
    return (sum >= (SetW + 1)'(SETS)) ? SetW'(sum - (SetW + 1)'(SETS)) : SetW'(sum);
  endfunction

  for (genvar e = 0; e < SETS; e++) begin : g_set
    // lane l solves the degrees l, l + LANES, l + 2 LANES and so on
    for (genvar d = 0; d < PAR; d++) begin : g_sym
      localparam int unsigned Lane = d % LANES;

      logic wr_en;

      assign wr_en = solve_insert_wr_valid_q[Lane] && (solve_insert_wr_deg_q[Lane] == DegW'(d))
          && (set_wr_q == SetW'(e));

      always_ff @(posedge clk) begin
        if (wr_en) set_sym_q[e][d] <= solve_insert_wr_sym_q[Lane];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_wr_q <= '0;
      set_rd_q <= '0;
    end else begin
      if (solve_insert_done_q) set_wr_q <= set_add(set_wr_q, (ILV_W + 1)'(1));
      if (set_pop) set_rd_q <= set_add(set_rd_q, (ILV_W + 1)'(ilv_depth(dl_rd_word.par_ilv)));
    end
  end

  // the sets of the block's codewords, codeword c at set_rd_q + c
  par_set_t [ILV_MAX-1:0] blk_set;

  for (genvar c = 0; c < ILV_MAX; c++) begin : g_blk_set
    assign blk_set[c] = set_sym_q[set_add(set_rd_q, (ILV_W+1)'(c))];
  end

  // parity into its slots
  logic          ins_valid;
  beat_t         ins_data;
  crs_tx_tuser_t ins_user;

  assign ins_valid = dl_rd_ok_q && dl_rd_word.valid;
  assign ins_user  = dl_rd_word.user;
  assign set_pop   = adv && ins_valid && dl_rd_word.par_last;

  // Slot j holds line symbol back = par_top - j counted from the block's end, which is
  // parity degree back / I of codeword I - 1 - (back mod I).
  logic [SLOT_W-1:0] ins_last_slot;

  assign ins_last_slot = SLOT_W'(ilv_depth(dl_rd_word.par_ilv) - 1'b1);

  always_comb begin
    for (int unsigned j = 0; j < BEAT_SYMS; j++) begin
      logic [  ParW-1:0] back;
      logic [SLOT_W-1:0] slot;
      logic [  DegW-1:0] deg;
      back = dl_rd_word.par_top - ParW'(j);
      deg  = DegW'(back >> dl_rd_word.par_ilv);
      slot = ~SLOT_W'(back) & ins_last_slot;
      if ((SlotW'(j) >= dl_rd_word.par_lo) && (SlotW'(j) < dl_rd_word.par_hi)) begin
        ins_data[j] = blk_set[slot][deg];
      end else begin
        ins_data[j] = dl_rd_word.data[j];
      end
    end
  end

  // output skid, entry 0 is on the bus
  beat_t         [SkidDepth-1:0] skid_data_q;
  crs_tx_tuser_t [SkidDepth-1:0] skid_user_q;
  logic          [ SkidCntW-1:0] skid_cnt_q;
  logic          [ SkidCntW-1:0] skid_cnt_next;
  logic                          skid_push;
  logic                          skid_pop;
  logic          [ SkidCntW-1:0] skid_wr_slot;

  assign skid_push = adv && ins_valid;
  assign skid_pop = m_axis_tx_tvalid && m_axis_tx_tready;
  assign skid_wr_slot = skid_pop ? skid_cnt_q - 1'b1 : skid_cnt_q;
  assign skid_cnt_next = skid_cnt_q + SkidCntW'(skid_push) - SkidCntW'(skid_pop);

  for (genvar e = 0; e < SkidDepth; e++) begin : g_skid
    logic load_beat;

    assign load_beat = skid_push && (skid_wr_slot == SkidCntW'(e));

    if (e + 1 < SkidDepth) begin : g_shift
      always_ff @(posedge clk) begin
        if (load_beat) begin
          skid_data_q[e] <= ins_data;
          skid_user_q[e] <= ins_user;
        end else if (skid_pop) begin
          skid_data_q[e] <= skid_data_q[e+1];
          skid_user_q[e] <= skid_user_q[e+1];
        end
      end
    end else begin : g_last
      always_ff @(posedge clk) begin
        if (load_beat) begin
          skid_data_q[e] <= ins_data;
          skid_user_q[e] <= ins_user;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_cnt_q          <= '0;
      insert_frame_hold_q <= 1'b0;
    end else begin
      skid_cnt_q          <= skid_cnt_next;
      insert_frame_hold_q <= skid_cnt_next == SkidCntW'(SkidDepth);
    end
  end

  assign m_axis_tx_tvalid = skid_cnt_q != '0;
  assign m_axis_tx_tdata  = skid_data_q[0];
  assign m_axis_tx_tuser  = skid_user_q[0];

endmodule
