# Cocos-RSFEC

Cocos-RSFEC is a Reed-Solomon encoder and soft-decision decoder for a 212.5 Gb/s
PAM4 lane, written in SystemVerilog. The receive side decodes hard decisions at
line rate over GF(2^10), 48 symbols a cycle, hands every hard failure to a
Chase engine, decodes short header codes bit by bit with a sequential (Fano)
search, and releases every beat exactly 1,024 cycles after it arrived. Code
profiles are switched under traffic through APB4.

```text
                 +--------------+   rows    +------------------+          +------------+
 s_axis_rx ----->| crs_rx_front |---------->| crs_delay_buffer |--------->| crs_rx_out |-----> m_axis_rx
 (hard bits,     | framing,     |           | 1,012 cycles,    |          | patch,     |
  levels,        | profiles,    |--+        | symbols + confs  |          | status     |
  strobes)       | confidences  |  |        +------------------+          +------------+
                 +--------------+  |               | confidence rows           ^ fetch
                                   |               v                           |
                                   +--> crs_syndrome -> crs_bm -> crs_chien_forney --+
                                   |         |                                        v
                                   +--> crs_lrs_select --> crs_chase ---------> crs_soft_queue
                                   |                                                  ^
                                   +--> crs_hdr_dec (16 Fano contexts) ---------------+

 s_axis_tx ---> crs_encoder (framing, crs_syndrome, erasure parity) ---> m_axis_tx
 apb -------->  crs_regs (profiles, H banks, counters, irq)          ---> irq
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
`make lint`, `make elab`, `make test`, `make coverage`, `make formal` and
`make mutants`. The EDA tools (Verilator 5.052, slang, Yosys with slang,
SymbiYosys with Yices and Bitwuzla, Verible) are expected on PATH. `JOBS` sets the number of parallel jobs of every target and defaults to
the number of cores.

Each bench is built once per parameter set and shared by all tests that use it.
The two top-level builds (large and small) are made first, while the unit
benches run, and the top-level cases are then handed to the workers one at a
time. Every bench is built with Verilator line and user coverage, and every run
leaves its own data file, so `make coverage` only merges and reports the data of
the last `make test`. Exclusions from the line and branch figures are listed with
a reason in `dv/coverage_report/exclusions.tsv`, and units allowed below the goal in
`dv/coverage_report/misses.tsv`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `rtl/lint/verilator.vlt` |
| `make elab` | Yosys with slang elaborates both builds and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | unit benches, model self-tests and top-level cocotb tests, directed and random on fixed seeds, with the bound checkers' assertions on and coverage collected |
| `make coverage` | merges the coverage of the last `make test` and reports lines and branches per unit of the shipped RTL and the hits of every cover point of the bound checkers; fails on an unhit cover point and on a unit under 90% of lines or branches that is not a listed miss |
| `make formal` | SymbiYosys proofs of `formal/*.sby` at small sizes, `JOBS` at a time, failing on any failed or undecided proof not listed in `formal/known_failures` |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` to a copy of the RTL and runs its catching test |
| `make mutant-proofs` | reruns the equivalence proofs of `dv/mutants/proved.tsv` with eqy or SBY (outside CI) |
| `make header-target` | header decoder model against exact ML on 20,000 (15,9) words |
| `make synth` | synthesis and timing of each unit on ASAP7 (outside CI, needs `FLOW_HOME`) |
| `make pnr` | placement, routing and sign-off timing of each unit on ASAP7, one unit at a time (outside CI, needs `FLOW_HOME`) |
| `make gates` | the small build's netlist from reset out of X in Icarus (`make gates-reset`) and one top-level cocotb case in Verilator (`make gates-test`) (outside CI, needs `FLOW_HOME`) |

## Measured results

| result | target | measured | make target |
|---|---|---|---|
| input stalls on the large build at full rate | none | 0 cycles without tready over 1,273 back-to-back beats and 35 random commits | `make test` (`test_large_line_rate`) |
| release latency of every beat and codeword end | exactly 1,024 cycles | 1,024 minimum and maximum | `make test` (`test_large_line_rate`) |
| commit taking effect, transmit side busy, idle or held by backpressure | within two codeword times | worst 1.08 codeword times, a transmit commit held by backpressure (13 cycles without the 10 in which `m_axis_tx_tready` was low, at most 2.00 codeword times with them); receive worst 1.00, transmit busy worst 1.00, transmit idle within 2 cycles; 49 receive and 53 transmit commits | `make test` (`test_large_profile_latency`, `test_large_profile_switches`) |
| header model against exact ML, 20,000 (15,9) words at 4.0 dB | at least 97% | 98.39%, 322 misses listed by the run | `make header-target` |
| header RTL against the model on target words | a few hundred | 250 of 250 | `make test` (`test_top_header.py`) |
| Chase RTL against the model on hard failures (bursts of b ≤ 4 followed by 31·b good codewords) | every model rescue reproduced, bit for bit | large, n = 528, t = 16, eta = 5: 17 of 17; n = 1,023: 17 of 17; small, eta = 4: 20 of 20; no mismatch | `make test` (`test_top_chase.py`) |
| soft overload, a hard failure in every payload codeword (runs of 64 and 24, n = 11·W, t = 16) with a full-budget header after each | the first four failures after an idle engine as the model, every other failure as the model or timed out, none wrong, counters equal to the model's | large: 88 failures, 9 rescued, 4 uncorrectable, 75 timeouts, 5 of 221 headers decoded; small: 88, 11, 5, 72, 5 of 221; no mismatch | `make test` (`test_top_chase.py`, `test_*_overload`) |
| formal proofs of queue entries, exact delay, search limits and profile handoff | every proof passes | 7 of 7, six unbounded and one bounded at 24 cycles, 5 minutes with two jobs | `make formal` |
| mutants | 30, each killed, proved equivalent or (at most two) waived | 26 killed, 2 proved equivalent (eqy, SBY), 2 waived, none surviving | `make mutants`, `make mutant-proofs` |
| line and branch coverage of the shipped RTL, merged over unit and top-level tests | at least 90% of lines and of branches in every unit, after the listed exclusions | not yet measured over a complete run | `make coverage` |
| cover points of the bound checkers | each hit at least once | not yet measured over a complete run | `make coverage` |
| unit timing at 480 MHz, WC corner after synthesis | no negative slack | every synthesized unit meets it, worst +259 ps (`crs_hdr_ctx`) | `make synth` |
| `crs_rx_front` laid out at 16 symbols a beat (10,839 cells after synthesis, 14,949 after routing) | no negative setup or hold slack at WC and BC, no DRC, every net routed | setup +1,234 ps (WC) and +1,468 ps (BC), hold +28 ps (WC) and +23 ps (BC), 0 DRC violations, all nets routed | `make pnr` (`make -C syn pnr-crs_rx_front`) |

Synthesis figures per unit are in `doc/implementation.rst`. The mutant table is
`dv/mutants/mutants.tsv`, with the equivalence proofs in `dv/mutants/proved.tsv`
and the waivers in `dv/mutants/waived.tsv`. `make mutants` fails on any other
survivor and on a third waiver. It does not rerun the proofs, which take
minutes and need eqy and SBY, so they are rerun by `make mutant-proofs`.

## Known issues

- The whole block has not been synthesized. `crs_chase` stops at the flow's
  memory check on two waiting queues held in `crs_ram_tp`, which has no macro
  view, and `crs_chase_lanes` and `crs_hdr_dec` have no synthesis figures, so
  the extension grant loop across the 16 header contexts is not timed.
  No layout (`make pnr`) and no gate-level check have been run.
- The receive front end's profile proof is bounded to 24 cycles from reset, and
  the header search proof cuts the contexts' branch decisions, so it covers the
  extension count for any decisions only. The proofs are listed in the
  verification document, section Formal proofs.
- The soft-queue and encoder proofs read internal registers of their units
  (live, pending and merged bits, the hard-result FIFO, the merge holding
  registers, the fetch pipeline, the current and pending profile), so a change
  to those registers needs the matching change in `formal/crs_soft_queue_fv.sv`
  or `formal/crs_encoder_fv.sv`.
- `make coverage` has not yet been run after a complete `make test`, so the
  coverage figures are open. Over the unit benches that had finished (all but
  the soft-queue bench, and no top-level test), 3,224 of 3,243 lines (99.4%)
  and 2,803 of 2,830 branches (99.0%) were covered, every unit with data met
  the goal, and 11 of the 12 cover points were hit. `cp_reset_full_queue` is
  not hit by the Chase unit bench and is expected from the top-level Chase test
  `reset_queue`.
- Only `crs_rx_front` has been laid out (`make pnr`). The other units have not
  been run, because a unit of 10,000 to 25,000 cells takes one and a half to
  two hours on the shared machine, and `crs_bm` and `crs_regs` cannot be
  reduced below about 100,000 cells by the beat width. `make pnr` fails until
  every unit of `PNR_UNITS` passes.
- No gate-level check (`make gates`) has been run. The gate-level checks use
  the small build of the whole block, and its synthesis had not finished.
- Coverage (`make coverage`) and formal (`make formal`) targets are not built
  yet, although every unit now runs at the top level.
- Mutants M26, M28 and M29 (Chase engine) survive their unit bench: two need a
  reset in the middle of soft work in the Chase bench, and the re-syndrome
  check (M28) cannot fail behind a correct winner search, so it needs an
  equivalence proof. They are listed in `dv/mutants/open.tsv`.
- The fourth target is measured with the transmit side idle only
  (`test_large_commit_latency`); commits with the transmit side busy or held
  by backpressure are covered in the encoder's unit bench, not at the top
  level.
- A soft-decode timeout is checked only for the fifth failure of a burst
  (all four contexts busy); a result that misses its lock is not provoked at
  the top level.
- Counter saturation is tested only in the register-block bench, by preloading
  a counter.
- `bash .ci/run` took about three quarters of an hour on eight cores before the
  top-level builds were shared, and has not been timed as a whole since. The
  two top-level builds remain the longest single steps of `make test`, and
  every mutant still builds its own bench.
