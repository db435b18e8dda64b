SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(abspath $(SYN_DIR)/..)

export PLATFORM = asap7
export DESIGN_NAME ?= crs_rsfec_top
export DESIGN_NICKNAME = crs_rsfec
export FLOW_VARIANT = $(DESIGN_NAME)$(if $(filter 1,$(LAYOUT)),_pnr)$(if $(filter small reduced,$(BUILD)),_$(BUILD))
export WORK_HOME ?= $(REPO_DIR)/build/syn

# sources
# A file named in the list but not yet written is skipped, so a unit that
# needs it fails at elaboration with an unknown module instead of the whole list.
RTL_LIST ?= $(REPO_DIR)/rtl/crs_rsfec.f
export VERILOG_FILES = $(wildcard $(addprefix $(REPO_DIR)/,$(filter %.sv %.v,$(file < $(RTL_LIST)))))
export VERILOG_DEFINES = -D CRS_ASAP7_MACROS
export SDC_FILE = $(SYN_DIR)/crs_rsfec.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# The block is synthesized bottom up. Every unit that the top instantiates is
# mapped in its own run, and the top run maps only the glue around them, with
# the units left as black boxes. A unit with a repeated module (a Chase lane, a
# header context) leaves that module as a black box too, and the module is
# mapped once on its own. The timing run of such a design links all the
# netlists below it. A flat run of the block did not finish mapping in 46
# minutes, and hierarchical runs of the Chase engine and the header decoder
# were still mapping after two hours, because every lane and context was
# mapped again as its own copy.
include $(SYN_DIR)/units.mk
ifeq ($(DESIGN_NAME),crs_rsfec_top)
export SYNTH_BLACKBOXES = $(BLOCK_UNITS)
export LINK_UNITS = $(BLOCK_UNITS) $(LEAF_UNITS)
else ifneq ($(LEAVES_$(DESIGN_NAME)),)
# A layout run maps such a unit flat, with its leaves at the reduced count of
# its layout parameters.
ifneq ($(LAYOUT),1)
export SYNTH_BLACKBOXES = $(LEAVES_$(DESIGN_NAME))
export LINK_UNITS = $(LEAVES_$(DESIGN_NAME))
endif
endif

# large build, per top
PARAMS_crs_rsfec_top = GF_M 10 BEAT_SYMS 48 N_MAX 1023 ETA_MAX 5 GF_POLY 1033 FCR 1 RESET_N 544 RESET_K 514
PARAMS_crs_regs = BEAT_SYMS 48 N_MAX 1023 ETA_MAX 5 GF_M 10
PARAMS_crs_rx_front = GF_M 10 BEAT_SYMS 48 N_MAX 1023
PARAMS_crs_syndrome = GF_M 10 BEAT_SYMS 48 PAR 32 GF_POLY 1033 FCR 1 CTX_W 67 OUT_GAP 11
PARAMS_crs_ers_queue = GF_M 10 PAR 32 ILV_LIMIT 4 SYN_DELAY 2
PARAMS_crs_erasure = GF_M 10 GF_POLY 1033 PAR 32 STAGES 3 ITER_PER_STAGE 11 CTX_W 139
PARAMS_crs_bm = GF_M 10 GF_POLY 1033 PAR 32 STAGES 3 ITER_PER_STAGE 11 CTX_W 789
PARAMS_crs_key_equation = GF_M 10 GF_POLY 1033 PAR 32 FOLD_CYCLES 11 CTX_W 469
PARAMS_crs_chien_forney = GF_M 10 BEAT_SYMS 48 N_MAX 1023 GF_POLY 1033 FCR 1
PARAMS_crs_delay_buffer = GF_M 10 BEAT_SYMS 48 LATENCY 1012
PARAMS_crs_soft_queue =
PARAMS_crs_rx_out = GF_M 10 BEAT_SYMS 48
PARAMS_crs_encoder = GF_M 10 BEAT_SYMS 48 N_MAX 1023 GF_POLY 1033 FCR 1
PARAMS_crs_lrs_select = GF_M 10 BEAT_SYMS 48 ETA_MAX 5
PARAMS_crs_chase = GF_M 10 BEAT_SYMS 48 N_MAX 1023 ETA_MAX 5 GF_POLY 1033 FCR 1
PARAMS_crs_chase_lanes = GF_M 10 BEAT_SYMS 48 ETA_MAX 5 GF_POLY 1033
PARAMS_crs_chase_lane = GF_M 10 BEAT_SYMS 48 ETA_MAX 5 GF_POLY 1033 SCORE_W 8
PARAMS_crs_hdr_dec = GF_M 10 BEAT_SYMS 48
PARAMS_crs_hdr_ctx =
# erasure units synthesized alone
PARAMS_crs_rx_marks = BEAT_SYMS 48
PARAMS_crs_rx_runs = BEAT_SYMS 48
PARAMS_crs_chien_errata = GF_M 10 GF_POLY 1033 FCR 1 PAR 32 POINTS 3 ROOTS 2 CTX_W 61

# layout, per top
# A unit too large to lay out in one piece near 30,000 cells keeps its field,
# code limits and pipeline but takes fewer symbols a beat, so only the paths
# across a beat get shorter. A unit made up mostly of state per codeword slot
# or per descriptor keeps fewer slots, corrections or limits instead, through
# a unit parameter whose default is the shipped value. A top without an entry
# here is laid out at the parameters above.

# 28,739 cells at 48 symbols a beat, 10,935 at 16
PNR_PARAMS_crs_rx_front = GF_M 10 BEAT_SYMS 16 N_MAX 1023

# 65,111 cells at 4 symbols a beat, the least that interleaving allows. Most of
# it is the descriptors and corrections of four codeword slots, which do not
# shrink with the beat. Applying the first four corrections of a codeword
# instead of all 21 brings it to 20,713 cells, and only the XOR tree over the
# corrections of a lane gets shorter.
PNR_PARAMS_crs_rx_out = GF_M 10 BEAT_SYMS 4 CORR_LIMIT 4

# 133,348 cells at 48 symbols a beat and 58,129 at 4, the least that
# interleaving allows, because the sums of four codeword slots and the queue of
# eight syndrome sets do not shrink with the beat. At t = 4 (PAR 8) it maps to
# 19,366 cells. The output gap is the block's.
PNR_PARAMS_crs_syndrome = GF_M 10 BEAT_SYMS 4 PAR 8 GF_POLY 1033 FCR 1 CTX_W 67 OUT_GAP 11

# 210,383 cells at 4 symbols a beat, the least that interleaving allows, and
# 99,190 with locators of degree 4 at most (T_LIMIT 4). Most of the rest is the
# 256-row replay ring, the 17 solver results that wait for their start row,
# the contexts and corrections of 16 codewords in flight and the two
# inverters. Replaying 64 rows behind the marks (REPLAY_LATENCY 64), 8
# codewords in flight (TAGS 8), one root a cycle (PICKS 1) and locators of
# degree 2 at most (T_LIMIT 2, t = 2 as for crs_encoder) bring it to 35,887
# cells. Every register stage stays, and so do the worst paths, from the
# ended codewords through the emit decision and from the row number into the
# ring. Only the ring, the waiting results, the selects by tag, the pick select
# and the sums over locator terms are shorter. A block is decoded only when its
# last solver result comes at most 56 cycles after its start row, which at 4
# symbols a beat covers single codewords and 2-way blocks but no 4-way block.
PNR_PARAMS_crs_chien_forney = GF_M 10 BEAT_SYMS 4 N_MAX 1023 GF_POLY 1033 FCR 1 T_LIMIT 2 REPLAY_LATENCY 64 TAGS 8 PICKS 1

# 157,254 cells at 8 symbols a beat, 27,427 with 4 parity symbols (PAR 4,
# t = 2). The syndromes, solver terms and parity sets of four codeword slots do
# not shrink with the beat. The solver keeps the cycles and lanes of 32 parity
# symbols, and the delay line and the ring of parity sets keep their depth.
PNR_PARAMS_crs_encoder = GF_M 10 BEAT_SYMS 8 N_MAX 1023 GF_POLY 1033 FCR 1 PAR 4

# The full-size unit (10 macros, 14,111 cells) ran out of memory twice in
# detailed routing. Its layout takes the beat of the small build, 16 symbols
# of 8 bits, which keeps the macro kind, the two banks, the pairing of columns
# and the pipeline with three columns instead of five. make synth still maps
# the full size.
PNR_PARAMS_crs_delay_buffer = GF_M 8 BEAT_SYMS 16 LATENCY 1012

# 42,487 cells, most of it the state of 256 entries in flops and the
# descriptors that wait for the RAM port. Keeping the first four corrections
# of every stored word (header masks are cut to the same bits) brings it to
# 30,564 cells with the same entries, arbitration and RAM macros.
PNR_PARAMS_crs_soft_queue = CORR_LIMIT 4

# 127,868 cells at 16 symbols a beat, the least that keeps two full groups of
# eight. The lists of four codeword slots do not shrink with the beat, and two
# slots (I up to 2) of two symbols a list bring it to 31,945 cells. The six
# stages and the worst path, from the start marks into the list offsets, stay,
# and the rank, pick and output selects are narrower.
PNR_PARAMS_crs_lrs_select = GF_M 10 BEAT_SYMS 16 ETA_MAX 2 SLOTS 2

# 97,619 cells at t = 16, 30,797 at t = 4 before the error evaluator was
# sized by the parity count (not synthesized since). The code limit is lower,
# so this build corrects fewer errors than the block, and the context is 61
# bits wide instead of the block's 789. The three stages and the iteration
# path stay, and the evaluator keeps t coefficients.
PNR_PARAMS_crs_bm = GF_M 10 GF_POLY 1033 PAR 8 STAGES 3 ITER_PER_STAGE 4 CTX_W 61

# The erasure unit is laid out at t = 4 like the solver, its nine steps
# folded into the same three stages, which maps to 16,223 cells.
PNR_PARAMS_crs_erasure = GF_M 10 GF_POLY 1033 PAR 8 STAGES 3 ITER_PER_STAGE 3 CTX_W 139

# 63,910 cells at 384 bits a row and 30,955 at 160, which did not reach
# routing. At 80 bits a row it maps to 21,153 cells. The search, the parity
# sum over all 24 rows, the two read ports and every register stage stay, and
# each read port selects from 80 bits instead of 384, so the read path is two
# levels shorter.
PNR_PARAMS_crs_hdr_ctx = BITS 80

# The H inputs of a context (1,920 at 80 bits a row) need a longer die edge
# than 40 % gives.
PNR_UTILIZATION_crs_hdr_ctx = 25

# The decoder is laid out flat with two contexts. Its check, ranking,
# permutation and result stages follow HDR_CONTEXTS and HDR_BITS, with the
# symbols of the widest full-length code that fits a row and one ranked
# sequence a context. Over H banks of 24 rows of 64 bits, which hold the
# (15,9) code over GF(2^4), it maps to 59,367 cells (186,261 with the stages
# sized by the package), most of it the two contexts. Banks of 18 rows of
# 32 bits bring it to 32,798 cells and hold every code over GF(2^2) and
# GF(2^3), each bank asking for two sequences at most. The register stages
# and the cycle counts stay, and the syndrome trees, rank lanes, symbol
# gathers and winner tree are shorter. The parity sum of a context keeps its
# five levels, and the worst path lies inside a context, because the winner
# choice is over two sequences instead of 16. Detailed routing of that size
# held more than 12 GB, so the layout keeps one context, which leaves the
# winner choice out.
PNR_PARAMS_crs_hdr_dec = GF_M 10 BEAT_SYMS 48 HDR_CONTEXTS 1 HDR_ROWS 18 HDR_BITS 32
PNR_UTILIZATION_crs_hdr_dec = 25

# The Chase engine is laid out flat with one lane, which covers every pattern
# only at ETA_MAX 1. It maps to 312,491 cells at 16 symbols a beat, because its
# solvers, check and scaled syndromes are sized by 32 parity symbols, and the
# two queues that wait for the hard result and the four contexts with their
# confidence stores do not shrink with the beat. With 4 parity symbols (PAR 4,
# t = 2), queues of two entries, two contexts, 4 symbols a beat and codewords
# of up to 63 symbols it maps to 34,544 cells (34,031 in the synthesis step
# of its layout run). The solvers keep their stages with fewer iterations,
# and the check keeps its 32 links, of which only the
# first four add. The error-value pipeline has one Horner step a locator term,
# so it is 14 stages shorter. The worst path runs from the read return into the
# row reader, and the worst between flops is a lane solver's iteration, whose
# logic is that of the block.
PNR_PARAMS_crs_chase = GF_M 10 BEAT_SYMS 4 N_MAX 63 ETA_MAX 1 GF_POLY 1033 FCR 1 LANES 1 PAR 4 FIFO_DEPTH 2 CONTEXTS 2

# 60,703 cells with two banks of 24 rows of 64 bits in flops. Most of the rest
# is the bound check of the 16 extension limits of each bank, one product a
# limit, so the banks keep the limits of two sequences, as many as the two
# contexts of the crs_hdr_dec layout search: 30,901 cells. Detailed routing of
# that size did not converge in over 70 minutes, so the banks are also cut to
# the 18 rows of 32 bits of the crs_hdr_dec layout. The counter read and the
# four check stages stay.
PNR_PARAMS_crs_regs = BEAT_SYMS 48 N_MAX 1023 ETA_MAX 5 GF_M 10 HDR_ROWS 18 HDR_BITS 32 HDR_SEQS 2

# small build, for the gate-level checks
# RESET_PROFILE is the packed crs_profile_t of n 255, k 223, t 16, every other
# field 0, as a number, because the flow passes overrides as key and value.
SMALL_PARAMS_crs_rsfec_top = GF_M 8 BEAT_SYMS 16 N_MAX 255 ETA_MAX 4 GF_POLY 285 FCR 1 RESET_N 255 RESET_K 223
SMALL_PARAMS_crs_regs = BEAT_SYMS 16 N_MAX 255 ETA_MAX 4 GF_M 8 RESET_PROFILE 17005823
SMALL_PARAMS_crs_rx_front = GF_M 8 BEAT_SYMS 16 N_MAX 255
SMALL_PARAMS_crs_syndrome = GF_M 8 BEAT_SYMS 16 PAR 32 GF_POLY 285 FCR 1 CTX_W 67 OUT_GAP 11
SMALL_PARAMS_crs_ers_queue = GF_M 8 PAR 32 ILV_LIMIT 4 SYN_DELAY 2
SMALL_PARAMS_crs_erasure = GF_M 8 GF_POLY 285 PAR 32 STAGES 3 ITER_PER_STAGE 11 CTX_W 139
SMALL_PARAMS_crs_bm = GF_M 8 GF_POLY 285 PAR 32 STAGES 3 ITER_PER_STAGE 11 CTX_W 659
SMALL_PARAMS_crs_key_equation = GF_M 8 GF_POLY 285 PAR 32 FOLD_CYCLES 11 CTX_W 403
SMALL_PARAMS_crs_chien_forney = GF_M 8 BEAT_SYMS 16 N_MAX 255 GF_POLY 285 FCR 1
SMALL_PARAMS_crs_delay_buffer = GF_M 8 BEAT_SYMS 16 LATENCY 1012
SMALL_PARAMS_crs_soft_queue =
SMALL_PARAMS_crs_rx_out = GF_M 8 BEAT_SYMS 16
SMALL_PARAMS_crs_encoder = GF_M 8 BEAT_SYMS 16 N_MAX 255 GF_POLY 285 FCR 1
SMALL_PARAMS_crs_lrs_select = GF_M 8 BEAT_SYMS 16 ETA_MAX 4
SMALL_PARAMS_crs_chase = GF_M 8 BEAT_SYMS 16 N_MAX 255 ETA_MAX 4 GF_POLY 285 FCR 1
SMALL_PARAMS_crs_chase_lanes = GF_M 8 BEAT_SYMS 16 ETA_MAX 4 GF_POLY 285
SMALL_PARAMS_crs_chase_lane = GF_M 8 BEAT_SYMS 16 ETA_MAX 4 GF_POLY 285 SCORE_W 8
SMALL_PARAMS_crs_hdr_dec = GF_M 8 BEAT_SYMS 16
SMALL_PARAMS_crs_hdr_ctx =

# reduced build, for the gate-level checks
# GF(2^8) at 4 symbols a beat, t up to 4 (8 parity symbols on the hard path and
# the encoder), single codewords only, one Chase lane (every pattern of ETA_MAX
# 1 has its own lane), one Fano context and H banks of 24 rows of 64 bits,
# which still hold the (15,9) header code over GF(2^4). The solver runs its 8
# iterations in one stage and the erasure unit its 9 steps. A stored word keeps
# 2t + ETA_MAX = 9 corrections, whose 180 bits also hold a header mask of 64
# bits. The replay runs 80 rows behind the marks, which covers the 24 rows of a
# codeword, the 46 cycles to its evaluator result and the 8 to the start
# values.
# RESET_PROFILE is n 63, k 55, t 4, every other field 0.
REDUCED_PARAMS_crs_rsfec_top = GF_M 8 BEAT_SYMS 4 N_MAX 63 ETA_MAX 1 GF_POLY 285 FCR 1 RESET_N 63 RESET_K 55 CHASE_LANES 1 HDR_CONTEXTS 1 HDR_ROWS 24 HDR_BITS 64 T_LIMIT 4 ILV_LIMIT 1 CHIEN_REPLAY 80 CHIEN_TAGS 8 CHIEN_PICKS 1 CHASE_QUEUE_DEPTH 16 CHASE_CONTEXTS 4
REDUCED_PARAMS_crs_regs = BEAT_SYMS 4 N_MAX 63 ETA_MAX 1 GF_M 8 HDR_ROWS 24 HDR_BITS 64 HDR_SEQS 1 T_LIMIT 4 ILV_LIMIT 1 RESET_PROFILE 4250687
REDUCED_PARAMS_crs_rx_front = GF_M 8 BEAT_SYMS 4 N_MAX 63
REDUCED_PARAMS_crs_syndrome = GF_M 8 BEAT_SYMS 4 PAR 8 GF_POLY 285 FCR 1 CTX_W 67 OUT_GAP 11
REDUCED_PARAMS_crs_ers_queue = GF_M 8 PAR 8 ILV_LIMIT 1 SYN_DELAY 2
REDUCED_PARAMS_crs_erasure = GF_M 8 GF_POLY 285 PAR 8 STAGES 1 ITER_PER_STAGE 9 CTX_W 139
REDUCED_PARAMS_crs_bm = GF_M 8 GF_POLY 285 PAR 8 STAGES 1 ITER_PER_STAGE 8 CTX_W 275
REDUCED_PARAMS_crs_key_equation = GF_M 8 GF_POLY 285 PAR 8 FOLD_CYCLES 11 CTX_W 211
REDUCED_PARAMS_crs_chien_forney = GF_M 8 BEAT_SYMS 4 N_MAX 63 GF_POLY 285 FCR 1 T_LIMIT 4 REPLAY_LATENCY 80 TAGS 8 PICKS 1
REDUCED_PARAMS_crs_delay_buffer = GF_M 8 BEAT_SYMS 4 LATENCY 1012
REDUCED_PARAMS_crs_soft_queue = CORR_LIMIT 9
REDUCED_PARAMS_crs_rx_out = GF_M 8 BEAT_SYMS 4 CORR_LIMIT 9
REDUCED_PARAMS_crs_encoder = GF_M 8 BEAT_SYMS 4 N_MAX 63 GF_POLY 285 FCR 1 PAR 8
REDUCED_PARAMS_crs_lrs_select = GF_M 8 BEAT_SYMS 4 ETA_MAX 1 SLOTS 1
REDUCED_PARAMS_crs_chase = GF_M 8 BEAT_SYMS 4 N_MAX 63 ETA_MAX 1 GF_POLY 285 FCR 1 LANES 1 PAR 8 FIFO_DEPTH 16 CONTEXTS 4
REDUCED_PARAMS_crs_chase_lane = GF_M 8 BEAT_SYMS 4 ETA_MAX 1 GF_POLY 285 SCORE_W 8 T_LIMIT 4
REDUCED_PARAMS_crs_hdr_dec = GF_M 8 BEAT_SYMS 4 HDR_CONTEXTS 1 HDR_ROWS 24 HDR_BITS 64
REDUCED_PARAMS_crs_hdr_ctx = ROWS 24 BITS 64

ifeq ($(BUILD),small)
export VERILOG_TOP_PARAMS = $(SMALL_PARAMS_$(DESIGN_NAME))
else ifeq ($(BUILD),reduced)
export VERILOG_TOP_PARAMS = $(REDUCED_PARAMS_$(DESIGN_NAME))
else ifeq ($(LAYOUT),1)
export VERILOG_TOP_PARAMS = $(or $(PNR_PARAMS_$(DESIGN_NAME)),$(PARAMS_$(DESIGN_NAME)))
else
export VERILOG_TOP_PARAMS = $(PARAMS_$(DESIGN_NAME))
endif

# Every step of the flow sources this after the platform's own settings,
# so repair and sign-off time the clear-to-Q arcs of the reset flops.
override export PLATFORM_TCL := $(SYN_DIR)/platform.tcl

# memory macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_256x256.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
# The delay buffer's macros are placed by a script instead of the macro
# placer, which turned their clock pins to the die edge, far from the flops
# that write them, and the macros then missed hold on their write pins. The
# die holds the six macros of the layout build in two rows.
ifeq ($(LAYOUT)-$(DESIGN_NAME),1-crs_delay_buffer)
export DIE_AREA = 0 0 240 250
export CORE_AREA = 2 2 238 248
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/crs_delay_buffer_macros.tcl
else
export CORE_UTILIZATION ?= $(or $(PNR_UTILIZATION_$(DESIGN_NAME)),40)
endif
export PLACE_DENSITY ?= 0.60

# Hold is repaired on estimated parasitics before detailed routing, and the
# extracted ones can take a few ps off a short path, so the repair overfixes.
# The encoder's delay-line macros lost 29 ps of hold at BC between global
# routing and the routed design, so that unit is repaired to 50 ps. The delay
# buffer's macro pins lost up to 40 ps the same way at a 20 ps margin.
PNR_HOLD_MARGIN_crs_encoder = 50
PNR_HOLD_MARGIN_crs_delay_buffer = 50
export HOLD_SLACK_MARGIN ?= $(or $(PNR_HOLD_MARGIN_$(DESIGN_NAME)),20)

# Detailed routing holds most of a layout's memory, and every router thread
# keeps its own workers, so the router runs on fewer threads than the other
# steps.
export PNR_ROUTE_CORES ?= 2
export PRE_DETAIL_ROUTE_TCL = $(SYN_DIR)/route_threads.tcl

# The platform adder map is cleared because it instantiates half-adder
# cells that the platform lists as dont_use.
export ADDER_MAP_FILE :=
