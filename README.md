# Cocos-RSFEC

Cocos-RSFEC is a Reed-Solomon encoder and soft-decision decoder for a 212.5 Gb/s
PAM4 lane, written in SystemVerilog. The receive side decodes hard decisions at
line rate over GF(2^10), 48 symbols a cycle, hands every hard failure to a
Chase engine, decodes short header codes bit by bit with a sequential (Fano)
search, and releases every beat exactly 1,024 cycles after it arrived. Code
profiles are switched under traffic through APB4.

Version 1.0 has every feature of the first release and no known data
corruption or hang. Symbol interleaving across two or four codewords, the
first item of the later work, has been added since, in both directions, and
passes its top-level tests. Errors-and-erasures decoding, the second item,
has been added since: symbols that the PCS marks as a burst are decoded as
erasures by the hard path and kept as erasures in the Chase decode. Its
figures and misses are given under Measured results and Known issues.
Sign-off is not complete. Layout (`make pnr`) has passed on the current RTL
for some units only, and several units that earlier releases laid out have not
been laid out again (see Known issues). The gate-level checks run on a reduced
build of the top, whose size limits are top-level parameters. Its netlist,
made before errors-and-erasures decoding was linked in, leaves reset with
every control output known and passes its top-level case against the model.

```text
                 +--------------+   rows    +------------------+          +------------+
 s_axis_rx ----->| crs_rx_front |---------->| crs_delay_buffer |--------->| crs_rx_out |-----> m_axis_rx
 (hard bits,     | framing,     |           | 1,012 cycles,    |          | patch,     |
  levels,        | burst marks, |--+        | symbols + confs  |          | status of  |
  strobes,       | runs,        |  |        +------------------+          | I slots    |
  burst marks)   | profiles     |  |               | replayed rows,       +------------+
                 +--------------+  |               | confidences               ^ fetch
                                   |               v                           |
                                   +--> crs_syndrome -> crs_ers_queue -> crs_erasure -> crs_bm
                                   |      (runs from the front end)      |             |
                                   |                                     | T, Gamma    v
                                   |           crs_chien_forney <--------|---- crs_key_equation
                                   |                  |                  v
                                   +--> crs_lrs_select -------------> crs_chase
                                   |                  |                  |
                                   |                  v                  v
                                   |               crs_soft_queue <------+   (fetched by crs_rx_out)
                                   |                  ^
                                   +--> crs_hdr_dec (16 Fano contexts)

 s_axis_tx ---> crs_encoder (framing, crs_syndrome, erasure parity, I-way blocks) ---> m_axis_tx
 apb -------->  crs_regs (profiles, H banks, counters, irq)                        ---> irq
```

## Features

- Large build (GF(2^10), 48 symbols a beat, n up to 1,023, eta up to 5) and
  small build (GF(2^8), 16 symbols a beat, n up to 255, eta up to 4) from one
  source. The primitive polynomial and the first generator root are build
  parameters, and every field constant is computed at elaboration.
- Receive framing with codewords that straddle beats, split beats, idle cycles
  inside codewords, aborts and rejected strobes, each reported in tuser.
- Hard decoding of shortened codes with t from 1 to 16. Roots past the
  shortened length, a locator whose degree differs from the solver's length,
  and zero error values are failures, so every output is a codeword or is
  flagged.
- Errors-and-erasures decoding from burst start and end marks in
  `s_axis_rx_tuser`. The burst state follows every accepted beat, ignored
  marks are marker errors with their own status bit and interrupt, and a
  profile's `ers_max` (0 to 2t) sets how many marked symbols a payload
  codeword may use as erasures, in up to four runs. A codeword with rho
  erasures and nu errors is corrected by the hard path when 2nu + rho <= 2t,
  so a marked line burst of I·2t symbols is corrected at depth I. A codeword
  with more marks or runs is decoded errors-only and flagged as dropped. Marked
  header symbols get confidence 0. Each codeword's status carries
  erasures-used and erasures-dropped flags, and two counters count them.
- Chase decoding of hard failures over up to five least-reliable symbols, with
  eight solver lanes and four codewords in flight, merged into the codeword's
  descriptor before its release.
- Header sequential decoder: modified Fano search on the binary trellis of a
  bank's H, hybrid permutations ranked by information-block confidence, 16
  sequences searched at once, per-sequence and global limits, and two H banks
  programmed through APB.
- Fixed 1,024-cycle latency and in-order release, with per-codeword status in
  tuser.
- Transmit encoder with run-time n and k, parity solved as erasures, full rate
  and backpressure.
- Symbol interleaving of two or four codewords of one profile, line symbol q
  of a block belonging to codeword q mod I, so a line burst of I·t symbols is
  corrected by the hard path. Blocks start on any lane, each codeword is hard
  and Chase decoded on its own, and the block's last beat carries one status
  per codeword. The encoder interleaves message blocks of I·k symbols and the
  parity of all I codewords at full rate.
- Size limits as top-level parameters whose defaults are the shipped builds
  (largest t, largest interleave depth, header contexts and H bank size, and
  the Chase and root-search queues). A build with lower limits refuses through
  APB every profile and H bank that it cannot decode, and shows its limits in
  the `BUILD` and `LIMITS` registers. Elaboration stops with a message that
  names the rule when the reset profile breaks a commit rule, or when the
  root-search replay, tags or picks or the Chase queue or contexts cannot
  serve every profile that the limits let in. The reduced build of the
  gate-level checks uses them.
- Profiles committed through APB4 and adopted at codeword boundaries, tags
  carried by every codeword, counters, sticky interrupt status and a C register
  header (`include/crs_rsfec_regs.h`).

The interface and registers are specified in `doc/interface.rst`. The other
documents are the architecture, the encoder, the Chase engine, the header
decoder, the verification, the implementation results and the design review.
Formal harnesses and their SymbiYosys tasks are kept in `formal/`.

## Running

The test command is `make test`. CI runs `bash .ci/run`, which installs the
pinned Python packages of `dv/requirements.txt` into `build/venv` and runs
`make lint-elab`, `make test`, `make coverage`, `make formal` and
`make mutants`. `make lint-elab` runs the steps of `make lint` and `make elab` in
one pool of `JOBS`, longest first, because the large build's elaboration alone
takes about as long as all of the lint steps. The EDA tools (Verilator 5.052,
slang, Yosys with slang, SymbiYosys with Yices and Bitwuzla, Verible) are
expected on PATH. `JOBS` sets the number of parallel jobs of every target and
defaults to the number of cores.

Each bench is built once per parameter set and shared by all tests that use
it. The two shipped top-level builds (large and small) are made first, their
C++ compiled with as many jobs as `JOBS` allows, and every other bench
builds and runs at a lower priority (`nice -n 10`). The other items follow,
longest first, from the CPU-time estimates in `dv/conftest.py`, and a
top-level item is placed only where its worker will find its build finished.
The top-level benches and the unit benches whose tests reach only ports make
only the toplevel's ports visible to VPI, so Verilator optimizes everything
below them, and every bench's C++ is compiled at `-O1`, except the Chase
engine benches, which set their own options.
The small Chase engine benches also make public the internal strobes that their
tests watch. The large one keeps every signal public, because with only those
strobes its C++ grows by half and compiles longer than its faster run saves.
The Verilator run-time library is compiled once for each set of compiler
options and copied into the other benches (`dv/common/objcache.py`), and a
rebuild recompiles only the C++ files that Verilator changed. Every bench but
the large and reduced top-level builds is built with Verilator line and user
coverage, and
every run leaves its own data file, so `make coverage` only merges and reports
the data of the last `make test`. Without the large top-level build's data the
report of a full run had the same lines and cover points and two fewer
branches (4,766 of 4,812 instead of 4,768), so that build is left
uninstrumented to shorten its build and runs. Exclusions from the line and branch figures are listed
with a reason in `dv/coverage_report/exclusions.tsv`, and units allowed without
figures in `dv/coverage_report/misses.tsv`.

Every bench is built with Verilator's `$error` at elaboration as an error, so
a bench cannot run a configuration that its unit refuses. Every bench starts
from Verilator's random initial state with seed 1, and
`CRS_SIM_SEED` sets another seed for that state without changing the stimulus
(for example `CRS_SIM_SEED=12 make test`).

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the large, small and reduced builds, waivers with reasons in `rtl/lint/verilator.vlt` |
| `make elab` | Yosys with slang elaborates the three builds and fails on a latch, a combinational loop, an undriven or a multiply driven net, checking the netlist before any clean-up so that logic without a load is checked too |
| `make lint-elab` | the steps of `make lint` and `make elab` together |
| `make test` | unit benches, model self-tests and top-level cocotb tests, directed and random on fixed seeds, with the bound checkers' assertions on and coverage collected |
| `make coverage` | merges the coverage of the last `make test` and reports lines and branches per unit of the shipped RTL and the hits of every cover point of the bound checkers; fails on an unhit cover point and on a unit under 90% of lines or branches that is not a listed miss |
| `make formal` | SymbiYosys proofs of `formal/*.sby` at small sizes, `JOBS` at a time, failing on any failed or undecided proof not listed in `formal/known_failures` |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` to a copy of the RTL and runs its catching test; fails on a survivor that is neither proved nor waived |
| `make mutant-proofs` | reruns the equivalence proofs of `dv/mutants/proved.tsv` with eqy or SBY (outside CI) |
| `make header-target` | header decoder model against exact ML on 20,000 (15,9) words |
| `make synth` | synthesis of every unit of the block and timing of the linked block on ASAP7; fails on negative slack or a failing endpoint in any unit or the block (outside CI, needs `FLOW_HOME`) |
| `make pnr` | placement, routing and sign-off timing of every unit of the block on ASAP7, one unit at a time, `crs_chase` and `crs_hdr_dec` flat at reduced lane and context counts, `crs_hdr_ctx` also on its own; fails when any unit has not passed (outside CI, needs `FLOW_HOME`) |
| `make gates` | the reduced build's netlist, synthesized unit by unit and joined into one file (`make gates-netlist`), from reset out of X in Icarus (`make gates-reset`) and one top-level cocotb case in Verilator (`make gates-test`) (outside CI, needs `FLOW_HOME`) |

## Measured results

| result | target | measured | make target |
|---|---|---|---|
| input stalls on the large build at full rate | none | 0 cycles without tready over 1,273 back-to-back beats and 35 random commits | `make test` (`test_large_line_rate`) |
| release latency of every beat and codeword end | exactly 1,024 cycles | 1,024 minimum and maximum | `make test` (`test_large_line_rate`) |
| commit taking effect, transmit side busy, idle or held by backpressure | within two codeword times | worst 1.06 codeword times, a transmit commit held by backpressure (18 cycles without the 20 in which `m_axis_tx_tready` was low, at most 3.20 codeword times with them); receive worst 1.00, transmit busy worst 1.00, transmit idle within 2 cycles; 49 receive and 53 transmit commits | `make test` (`test_large_profile_latency`, `test_large_profile_switches`) |
| input stalls and release latency on the large build with interleaving, random switches among I = 1, 2 and 4 with different n, t and eta, back to back at full rate with split beats | no stall, every beat and block end exactly 1,024 cycles | 0 cycles without tready over 1,055 back-to-back beats, 40 blocks and 24 commits; every beat and all 40 block ends at 1,024 cycles (small build: 983 beats, 40 blocks, the same) | `make test` (`test_top_interleave.py`, `test_large_target1_switches`) |
| commit taking effect with I changing | within two block times | receive worst 0.94 block times (small build 0.88); transmit at full rate 0.45 (small 0.97); transmit under backpressure 0.71 without the cycles in which `m_axis_tx_tready` held the output (small 0.90), 1.07 with them (small 1.29); the transmit side idle, busy and under backpressure | `make test` (`test_*_commit_latency` of `test_top_interleave.py`) |
| Chase RTL against the model at I = 2 and 4 | every model rescue reproduced, bit for bit | four failing codewords in one 4-way block (n = 768 large, n = 255 small) and two plus two across two 2-way blocks: no mismatch on either build | `make test` (`test_*_chase` of `test_top_interleave.py`) |
| last Chase merge of four failures in one 4-way block (eta = 5, t = 16, n = 768), after the block's last input beat | before the block's lock (935 cycles) | 792 cycles (merges at 532, 619, 706, 792); small build, 4 × 255: 723 | `make test` (`test_chase_engine.py`, `block_budget`) |
| line bursts with interleaving | I·t symbols corrected by the hard path, I·t + 1 flagged or rescued as the model says | 12 bursts per build, every I·t burst corrected; of the codewords given t + 1 errors, 2 flagged and 4 rescued, as the model | `make test` (`test_*_line_bursts`) |
| input stalls and release latency on the large build with marked bursts in most codewords, random switches among `ers_max`, t and I, back to back at full rate with split beats | no stall, every beat and block end exactly 1,024 cycles, every codeword as the model | no cycle without tready and every beat and block end at 1,024 cycles over 40 blocks and 24 commits; 51 codewords used their erasures and 1 dropped them, every codeword within 2nu + rho <= 2t corrected and all as the model (small build: 60 blocks, 56 used, 1 dropped, the same) | `make test` (`test_top_erasure.py`, `test_*_target1_erasures`) |
| Chase RTL against the model on hard failures with erasures (2nu + rho > 2t), at I = 1 in bursts of four and at I = 4 with four in one block | every model rescue reproduced, bit for bit | 19 of 19 failing codewords rescued by the model on each build, every one reproduced; no mismatch | `make test` (`test_*_target2_erasures`) |
| last Chase merge of four failures with erasures in one 4-way block (eta = 5, t = 16, n = 768, rho 28 and 29), after the block's last input beat | before the block's lock (935 cycles) | 836 cycles (merges at 548, 646, 740, 836); small build: 787 | `make test` (`test_chase_engine.py`, `erasure_budget`) |
| four failures with erasures (rho 28 or 29, t = 16, eta = 5, n = 768) in one 4-way block, four such blocks each followed by 32 blocks that decode, at the top level | every codeword rescued as the model gives it, none released with `timeout` | 16 of 16 rescued and equal to the model's words, every beat at 1,024 cycles (large build only) | `make test` (`test_top_erasure.py`, `test_large_block_lock_erasures`) |
| hard result of a codeword after its block's end row, with up to 2t errata positions | at most about 280 cycles | worst 300 cycles on the large build (mixed-depth blocks back to back, t errors each), 289 for 4-way blocks with 2t errata positions each, 265 to 269 for single codewords; small build worst 283 | `make test` (`test_chien_forney_large.py`, `test_chien_forney_small.py`) |
| hard decoding with erasures | every codeword with 2nu + rho <= 2t corrected, as the model and reedsolo say | rho = 2t alone, 2nu + rho = 2t at several splits (30 + 1, 20 + 3 on the large build), 2t + 1, marked line bursts of I·2t at I = 1, 2 and 4, correct marked symbols, erasures on parity symbols and on symbols 0 and n − 1, rho = `ers_max` + 1 and five runs dropped, and the last-Forney-syndrome-zero case, all as the model on both builds | `make test` (`test_*_hard_corners`) |
| header model against exact ML, 20,000 (15,9) words at 4.0 dB | at least 97% | 98.39%, 322 misses listed by the run | `make header-target` |
| header RTL against the model on target words | a few hundred | 250 of 250 | `make test` (`test_top_header.py`) |
| Chase RTL against the model on hard failures (bursts of b ≤ 4 followed by 31·b good codewords) | every model rescue reproduced, bit for bit | large, n = 528, t = 16, eta = 5: 17 of 17; n = 1,023: 17 of 17; small, eta = 4: 20 of 20; no mismatch | `make test` (`test_top_chase.py`) |
| soft overload, a hard failure in every payload codeword (runs of 64 and 24, n = 11·W, t = 16) with a full-budget header after each | the first four failures after an idle engine as the model, every other failure as the model or timed out, none wrong, every header exactly as the model, counters equal to the model's | large: 88 failures, 9 rescued, 4 uncorrectable, 75 timeouts, 5 of 221 headers decoded; small: 88, 11, 5, 72, 5 of 221; no mismatch | `make test` (`test_top_chase.py`, `test_*_overload`) |
| formal proofs of queue entries, exact delay, search limits and profile handoff | every proof passes | 7 of 7, all unbounded (k-induction), 84 s with eight jobs | `make formal` |
| mutants | 30, each killed, proved equivalent or (at most two) waived | 68 rows: 24 of the first draw (six left when their lines were removed), 12 drawn over the interleaving lines, 10 over the register, front-end and first erasure-unit lines of an earlier release, 10 over the four erasure units added after them (M62 left because it does not build, and M63 drawn in its place) and 12 over the lines that linked errors-and-erasures decoding into the block (M64 to M75). 61 killed, 6 proved equivalent (M06, M35 and M63 with eqy, M51, M56 and M75 with SBY), 1 waived (M72, a reset value of the winner pass that every later write covers, whose proof did not finish in 15 minutes), none surviving. All 68 rows were run on the current RTL; of the proofs, those of M06, M63 and M75 were run on it, that of M35 was stopped unfinished and those of M51 and M56 were not run again | `make mutants`, `make mutant-proofs` (rows and proofs run alone by `dv/mutants/run.py` and `dv/mutants/prove.py` with their ids) |
| line and branch coverage of the shipped RTL, merged over unit and top-level tests | at least 90% of lines and of branches in every unit, after the listed exclusions | 4,947 of 4,957 lines (99.8%) and 5,898 of 5,948 branches (99.2%); lowest `crs_chien_forney` for lines (97.7%) and `crs_hdr_search` for branches (95.5%) | `make coverage` |
| cover points of the bound checkers | each hit at least once | 64 of 64 hit, fewest `cp_reset_full_queue` (1), `cp_t_plus_one_errors` (3) and `cp_block_longest_span` (3); of the erasure cover points `cp_root_on_erasure` (8) and `cp_ers_timeout` (9) | `make coverage` |
| reduced build's netlist (306,434 cells) from X in Icarus | every control output known after reset | all seven known (`s_axis_rx_tready`, `s_axis_tx_tready`, `apb_pready` 1, the others 0), 63 s, 3.2 GB | `make gates-reset` |
| reduced build's netlist against the model in Verilator | hard decodes with corrections, one Chase rescue and one header decode as the model | 10 payload codewords, the rescue and the header equal to the model, 55 minutes and 6.0 GB with cell models from the Liberty files | `make gates-test` |
| `bash .ci/run` wall time | about 30 minutes on eight cores, well inside 120 minutes on two | on commit 696cfa5, a fresh clone with `CI=true`, an empty `HOME` and `JOBS` at its default of eight, with no other job on the machine: 21 minutes in all, of it 660 s test (456 passed), the rest `make venv`, `make lint-elab`, coverage, formal (7 of 7) and mutants (68 rows); on an earlier suite (302 tests, 56 mutant rows) with two cores kept free of other jobs (`taskset -c 0,1`, `JOBS=2`): 53 minutes, of it 2,415 s test. The current suite has not been timed on two cores | `bash .ci/run` steps (`make lint-elab`, `test`, `coverage`, `formal`, `mutants`) |
| unit and block timing at 480 MHz, WC corner after synthesis | no negative slack | every unit and the linked block meet it on commit 7842aff. `crs_chase`, whose winner stage has changed since, meets it again on 7c2a29e, the current RTL (+741 ps, lanes linked), and the block's link was not run again after that change. Block on 7842aff: 4,537,078 cells and 19 macros, +175 ps (`crs_regs`, a counter read to `apb_prdata`), +322 ps register to register (`crs_hdr_dec`); paths through the reset edge copies +746 ps or more; the units alone timed without the clear-to-Q arcs, the linked `crs_chase`, `crs_hdr_dec` and block with them | `make synth` (with `crs_lrs_select`, `crs_hdr_dec` and the block's link run again alone, implementation document, section Current RTL) |

Layout of single units on ASAP7 at 480 MHz, from `make pnr`
(`make -C syn pnr-<unit>`), with the ports timed against one of the unit's own
flops and the clear-to-Q arcs of the reset flops timed. The target is every
net routed, no DRC violation and no negative setup or hold slack at WC and BC.
The table gives the state of every unit of `make pnr` on its current RTL. The
implementation document (section Layout results) keeps every run, the earlier
ones included.

| unit | layout parameters | RTL commit | cells after synthesis / routing | setup WC / BC | hold WC / BC | DRC | run time, peak memory | result |
|---|---|---|---|---|---|---|---|---|
| `crs_syndrome` | `BEAT_SYMS` 4, `PAR` 8 (t = 4), `CTX_W` 67 | 7842aff | 19,571 / 20,538 | +657 / +1,218 ps | +61 / +10 ps | 0 | 49 min, 6.0 GB | passes |
| `crs_chase` | flat, one lane, `BEAT_SYMS` 4, `N_MAX` 63, `ETA_MAX` 1, `PAR` 4 (t = 2), two contexts | 7c2a29e | 46,088 / 47,437 | +721 / +1,267 ps | +52 / +14 ps | 0 | 77 min, 12.8 GB | passes |
| `crs_regs` | banks of 18 rows of 32 bits, two sequences a bank | 7842aff | 20,572 / 30,539 | +69 / +686 ps | +59 / +6 ps | 0 | 65 min, 7.2 GB | passes |
| `crs_ers_queue` | full size | 7842aff | 7,229 / 11,368 | +982 / +1,335 ps | +66 / +13 ps | 0 | 16 min, 3.2 GB | passes |
| `crs_key_equation` | full size | 7842aff | 19,117 / 26,442 | +876 / +1,241 ps | +84 / +16 ps | 0 | 39 min, 6.8 GB | passes |
| `crs_hdr_dec` | flat, one Fano context, banks of 18 rows of 32 bits | 7842aff | 22,949 / 25,266 | +297 / +1,069 ps | +65 / +10 ps | 0 | 52 min, 7.8 GB | passes |
| `crs_erasure` | `PAR` 8 (t = 4), three stages of three steps | 7842aff | 16,223 / 18,946 | +810 / +1,273 ps | +87 / +10 ps | 0 | 23 min, 5.4 GB | passes |
| `crs_rx_front` | `BEAT_SYMS` 16 | 7842aff | 28,500 / 37,329 | +891 / +1,082 ps | +58 / +11 ps | 0 | 61 min, 9.9 GB | passes |
| `crs_rx_out` | `BEAT_SYMS` 4, `CORR_LIMIT` 4 | 26b1362 | 20,713 / 22,646 | +600 / +1,170 ps | +58 / +12 ps | 0 | 147 min, 7.0 GB | passed on earlier RTL, not laid out on the current RTL |
| `crs_lrs_select` | `BEAT_SYMS` 16, `ETA_MAX` 2, `SLOTS` 2 | 64323d0 | 31,945 / 31,927 | +589 / +1,125 ps | +65 / +16 ps | 0 | 78 min, 11.2 GB | passed on earlier RTL, not laid out on the current RTL |
| `crs_chien_forney` | `BEAT_SYMS` 4, `T_LIMIT` 2, `REPLAY_LATENCY` 64, `TAGS` 8, `PICKS` 1 | d436cb5 | 35,887 / 36,975 | +721 / +1,240 ps | +59 / +17 ps | 0 | 69 min, 10.8 GB | passed on earlier RTL, not laid out on the current RTL |
| `crs_bm` | `PAR` 8, `ITER_PER_STAGE` 4 (t = 4), `CTX_W` 61 | 7842aff | 26,542 / 26,916 | +810 / +1,251 ps | +88 / +14 ps | 0 | 33 min, 7.3 GB | passes |
| `crs_delay_buffer` | `GF_M` 8, `BEAT_SYMS` 16, six macros placed by script, hold margin 50 ps | 7842aff | 4,901 / 18,357 | +698 / +1,196 ps | +55 / +19 ps | 0 | 29 min, 9.5 GB | passes |
| `crs_encoder` | `BEAT_SYMS` 8, `PAR` 4 (t = 2) | 64323d0 | 27,427 / 28,698 | +719 / +1,234 ps | +12 / −9.4 ps | 0 | 46 min, 9.1 GB | missed after two attempts; a third with a 50 ps hold margin was not routed |
| `crs_soft_queue` | `CORR_LIMIT` 4 | none | none | none | none | none | none | not laid out on the current RTL |
| `crs_hdr_ctx` | `BITS` 80 | 7075dfc | 21,153 / none | +147 ps estimated after global routing | +20.2 ps estimated after global routing | 926 violations when stopped | none | not routed, detailed routing stopped three times |

Only the rows on commits 7842aff and 7c2a29e time the clear-to-Q arcs. The
layouts of the earlier rows were signed off without them, and their databases
are not kept. The setup figures of `crs_syndrome` are those of
`make -C syn pnr-recheck-crs_syndrome` under the current constraints, because
the sign-off at the end of that run still timed the paths from the unit's
`rst_n` port through the clear arcs, which are false paths now (section
Constraints of the implementation document).

`make pnr` lays out every unit of the block. Units that map to more than
about 30,000 cells at their shipped parameters are laid out at the reduced
sizes of the table, so their slack is an upper bound for the block.
`crs_chase` and `crs_hdr_dec` are laid out flat rather than as glue beside
`crs_chase_lane` and `crs_hdr_ctx`, and `crs_hdr_ctx` is laid out on its own
as well. `crs_delay_buffer` is laid out at the beat of the small build with
six macros of the same kind in the same banks, pairs and scripted placement
instead of ten, because detailed routing of the full size ran out of memory
twice. Its full size is covered by `make synth` only. The layout parameters
of every unit, which default to the shipped values, are listed in the
implementation document (section Layout) and in `syn/config.mk`. Detailed
routing runs on 2 threads (`PNR_ROUTE_CORES`) and the other layout steps on 3
(`PNR_CORES`).

Synthesis and layout figures per unit are in the implementation document,
sections Results and Layout results. The mutant table is
`dv/mutants/mutants.tsv`, with the equivalence proofs in `dv/mutants/proved.tsv`
and the waivers in `dv/mutants/waived.tsv`. Each mutant is applied to its own
copy of the RTL. The mutants caught by one test run one after the other, and
each takes over the bench build of the one before, so only the C++ of the
mutated unit is recompiled. `make mutants` fails on any other survivor and on
a third waiver. It does not rerun the proofs, which take
minutes and need eqy and SBY, so they are rerun by `make mutant-proofs`.

## Known issues

- `make pnr` fails and the layout sign-off is incomplete. On the current RTL
  and constraints `crs_rx_front`, `crs_syndrome`, `crs_bm`, `crs_chase`,
  `crs_regs`, `crs_delay_buffer`, `crs_ers_queue`, `crs_erasure`,
  `crs_key_equation` and `crs_hdr_dec` pass (table above). The other units are not
  signed off:
  - `crs_rx_out`, `crs_lrs_select` and `crs_chien_forney` passed on earlier RTL, before
    errors-and-erasures decoding changed them or the shared package, and
    without the clear-to-Q arcs timed. They were not laid out again for lack
    of time.
  - `crs_encoder` missed after two attempts. Its second attempt routed with no
    DRC violation and setup +719 / +1,234 ps, but hold −9.4 ps at BC on 104
    endpoints, every one a write-data pin of its delay-line macros. A third
    attempt with a 50 ps hold margin reached global routing with +49.3 ps of
    estimated hold, and its detailed routing was stopped twice for memory.
  - `crs_hdr_ctx` at 80 bits a row has not been routed. Global routing ended
    with +147 ps setup and +20.2 ps hold (estimated), and detailed routing
    was stopped three times, with 926 violations left. At 160 bits a row it
    did not reach routing in two attempts.
  - `crs_soft_queue` has not been laid out on its current RTL (37
    corrections a descriptor).
  - Detailed routing of 20,000 to 47,000 cells held 6 to 13 GB, so at most two
    routings ran side by side on the 24 GB machine, and none beside the
    block's timing run.
- The gate-level checks run on a reduced build, not on the shipped ones,
  because the small build's netlist (2,112,931 cells) held more than 13 GB in
  Verilator and 15 GB in Icarus without reaching the first simulated cycle,
  and the large build is larger still. The reduced build (GF(2^8), 4 symbols a
  beat, n up to 63, t up to 4, single codewords, eta 1, one Chase lane, one
  Fano context, H banks of 24 rows of 64 bits, a 64-row root-search replay
  and a 16-entry Chase queue) is set by the size limits and further
  top-level parameters whose defaults are the shipped builds. Its netlist has
  306,434 cells (`make gates-netlist`, commit 74a6a97), 2 % above the 300,000
  aimed at. From X in Icarus it leaves reset with every control output known
  (`make gates-reset`, 63 s, 3.2 GB). The top-level case on the netlist
  (`make gates-test`) failed with the platform cell models (52 minutes,
  7.5 GB, nearly all of it verilating and compiling): 108 output beats
  differed from the model. The cause is the simulator, not the netlist.
  Verilator 5.052 lets the platform model of the reset flop
  `DFFASRHQNx1_ASAP7_75t_R` take a D that another flop updates on the same
  edge, so a chain of such flops shifts a stage early (two chained cells
  show it, Icarus does not). Every unit's netlist, driven in Icarus with the
  inputs that the unit saw in the passing RTL case, matched the RTL outputs
  on every cycle. `make gates-test` therefore now runs Verilator on cell
  models made from the Liberty files (one assignment or flop a cell), with
  which the replays of `crs_rx_front` and `crs_rx_out` that had failed match,
  and `make gates-reset` keeps the platform models in Icarus. On them the
  case passes on the netlist: ten payload codewords with corrections, one
  Chase rescue and one header decode, equal to the model (`make gates-test`,
  55 minutes, 6.0 GB). No test guards against the simulator fault itself.
  The reduced case does
  not exercise more than one lane, one context, interleaving or a Chase list
  longer than one symbol, which only the RTL tests cover.
- Errors-and-erasures decoding misses one budget of its plan, and the layout
  sign-off of the units it changed is incomplete (see the first item):
  - The hard result of a codeword comes up to 300 cycles after its block's
    end row on the large build (283 on the small one), against about 280 in
    the plan (`make test`, `test_chien_forney_large.py`). The values at error
    roots and erasures come from a 34-cycle pipeline that takes three
    positions a cycle after the root search. Taking three roots a cycle
    instead of two brought it only to 293, and was not kept. The Chase
    engine's budget still holds, its last merge of four failures with
    erasures in one 4-way block coming at 836 cycles against the lock at 935.
  - `crs_lrs_select` keeps a list over every symbol and one over the unmarked
    symbols, which doubles the unit to 545,179 cells (276,163 before), at
    +830 ps (`make synth`). The linked block has 23 % more cells than before
    the feature (4,537,078 against 3,684,506).
  - The gate-level checks ran on the reduced build's netlist from before the
    feature was linked in. The reduced build now replays 80 rows instead of
    64 and holds the erasure units, and its netlist has not been made or
    checked again.
  - `crs_chase_win` keeps two context inputs that it no longer reads (the
    scaled syndromes and Γ of every context), with a lint waiver, because
    its winner pass recovers the received word's syndromes from T and Γ
    during the solve.
  - On the small build, rho = 2t − 2 with two unmarked errors often decodes to
    a wrong codeword, as the interface specification says, so the top-level
    Chase target with erasures gives its failing codewords three or four
    unmarked errors.
- The units alone in `make synth` on commit 7842aff were timed without the
  clear-to-Q arcs. Those arcs start only at the edge copies inside the block,
  where the linked block times them, or at a unit's `rst_n` port, where they
  are false paths, so a unit's own figure can only be optimistic on a path
  from its `rst_edge_n` port.
- The block's timing after synthesis leaves out the paths through
  `dp_rst_n` and `apb_rst_n`. Each is one net from `crs_reset_sync` into
  thousands of pins, because every unit was mapped with its reset as an ideal
  input port, and it is buffered only in layout, which has not been run on the
  block. Unbuffered, the datapath reset put one flop at −33,482 ps in the
  first timing run of the linked block (`make synth`). The edge copies
  `dp_rst_edge_n` and `apb_rst_edge_n` drive 135 and 129 flops and are timed
  through their clear-to-Q arcs, with +746 ps or more in the linked block
  (implementation document, section Current RTL).
- The header search proof cuts the contexts' branch decisions, so it covers
  the extension count for any decisions only. The soft-queue, encoder and
  receive front-end proofs read internal registers of their units, so a change
  to those registers needs the matching change in `formal/crs_soft_queue_fv.sv`,
  `formal/crs_encoder_fv.sv` or `formal/crs_rx_front_fv.sv`.
- The mutant proof of M06 holds on `crs_bm` at GF(2^3) only, that of M51
  on `crs_erasure` at GF(2^4) with two parity symbols, and that of M63 on
  `crs_chien_errata` at GF(2^3) with four parity symbols. The proof of M56
  holds on `crs_rx_runs` at 16 symbols a beat and only for framing marks in
  which a payload block ends after its start since the last reset, as
  `crs_rx_front` gives them. Marks that end a block right after a reset,
  before any start, would tell the two copies apart. The proof compares
  `emit_s0`, the only reader of the changed flop, not the outputs. That of
  M75 holds on `crs_bm` at GF(2^3) with four parity symbols and one stage.
  The proofs of M35, M51 and M56 were not run again on the current RTL.
  `make mutants` takes these proofs from `dv/mutants/proved.tsv` without
  rerunning them (`make mutant-proofs` reruns them).
- M72 is waived, not proved: setting `conv_busy_q` at reset in
  `crs_chase_win` only writes a context's target row that every later
  resolve rewrites before it is read, but its miter proof did not finish in
  15 minutes.
- Three cover points are proxies for their corner case: `cp_t_plus_one_errors`
  is a solver length of t + 1, `cp_root_past_n` is a locator with fewer roots
  inside the codeword than its degree, and `cp_commit_back_to_back` is a
  commit while an earlier one is still pending. Counter saturation is hit only
  in the register-block bench, by preloading a counter.
- The fourth target counts a transmit commit under backpressure without the
  cycles in which `m_axis_tx_tready` holds the output, because no symbol moves
  in them. A hold longer than about one codeword time would carry any commit
  past two codeword times of wall clock.
- A Chase or header result that reaches its soft-queue entry after the fetch
  cannot be provoked at the top level, because the Chase and header budgets
  finish every result before the fetch, so `cp_merge_after_lock` is hit by the
  soft-queue bench alone (verification document, section Soft overload). The
  headers of the soft overload test use all 4,096 extensions of the global
  count, but a legal bank never has a request refused by it.
- Each Fano context reads H through two ports so that the wide read stays out
  of the move loop, which makes a context about 44% larger than with one port.
- `bash .ci/run` has not been timed on eight quiet cores. It took 33
  minutes on eight cores shared with two layouts and a synthesis (`JOBS=5`),
  and an earlier, smaller suite took 53 minutes on two cores kept free of
  other jobs, so neither the 30 minutes aimed at on eight nor the time of the
  current suite on two is shown. Of the 3,402 CPU seconds that `make test`
  spent on two cores before the size-limit tests were added, the two
  top-level builds took 990, and every cocotb process spends 5 to 9 s of CPU
  importing galois and compiling its field code, which is most of the cost of
  a short top-level item.
