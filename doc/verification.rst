Verification
============

The design is verified by simulation and by formal proofs. The unit benches,
the model self-tests and the top-level cocotb tests run under ``make test``
with the bound checkers (``rtl/chk/crs_*_chk.sv``) enabled. The mutant run
(``make mutants``) measures how well those tests catch injected faults. The
formal proofs run under ``make formal`` and cover the properties that random
traffic reaches least often: queue entry lifetimes, exact delay, search limits
and profile handoff.

Formal proofs
-------------

Each proof is a SymbiYosys task in ``formal/``. A harness module
(``formal/crs_*_fv.sv``) instantiates one unit with small parameters, resets it
in the first cycle, leaves every other input free under the assumptions listed
below and checks immediate assertions. Instead of a scoreboard, a harness
follows one tagged item chosen by the solver (a queue entry, a row) or keeps a
small shadow of the newest committed profile. Two proofs replace nets by cut
points, so that their drivers become free inputs, which can only add
behaviour. The cut nets are the branch decisions of the header contexts and
the read data of the queue's descriptor array.

A proof in ``prove`` mode is unbounded (k-induction). A proof in ``bmc``
mode holds for every trace of at most the stated number of cycles from reset.
``make formal`` runs the proofs ``JOBS`` at a time, prints one line per proof
and fails on any result other than a pass, including an undecided induction
and a time-out (15 minutes a proof). A proof listed in
``formal/known_failures`` records a known design bug. It may fail without
failing the target and its result is still printed, while a listed proof that
passes fails the target, so the list stays current. The list is empty.

.. list-table::
   :header-rows: 1
   :widths: 30 14 20 12 8 8

   * - Property
     - Unit
     - Parameters
     - Mode and depth
     - Result
     - Run time
   * - Every row leaves exactly ``LATENCY`` cycles after it entered, with its
       row number, sideband and symbols; output rows advance by one, so none is
       lost or repeated; no row is valid before ``LATENCY`` cycles after reset
     - ``crs_delay_buffer``
     - ``LATENCY`` = 6, ``GF_M`` = 2, ``BEAT_SYMS`` = 1
     - prove, k = 10
     - pass
     - 2 s
   * - Each fetch returns exactly one result ``FETCH_LATENCY`` cycles later;
       the probe reports the tagged entry live exactly from its allocation to
       its fetch; the fetch reads the tagged entry, whose last write is the
       merged result when a merge was acknowledged and the hard result
       otherwise; an acknowledged merge was written before the fetch; nothing
       is written to a merged entry before it is allocated again; the timeout
       flag is set exactly when the entry was claimed and not merged
     - ``crs_soft_queue``
     - 256 entries (fixed), 4-bit descriptor tokens
     - prove, k = 2
     - pass
     - 191 s
   * - A running context has taken fewer steps than its step limit, so it stops
       within the limit; it never makes more extensions than its own limit and
       requests one only below it
     - ``crs_hdr_ctx``
     - full datapath
     - prove, k = 4
     - pass
     - 14 s
   * - The global count never exceeds 4,096 and grows by exactly the number of
       extensions the 16 contexts make in the cycle, so the extensions of one
       search never exceed 4,096; every context stays within its own limit
     - ``crs_hdr_search``
     - 16 contexts, branch decisions cut
     - prove, k = 2
     - pass
     - 211 s
   * - A commit pulse follows exactly every accepted APB write to COMMIT with
       the direction's bit set, plus one after reset; a profile output changes
       only together with its pulse
     - ``crs_regs``
     - small build
     - prove, k = 3
     - pass
     - 8 s
   * - Every codeword start carries the newest profile committed before it,
       so a later commit replaces an unadopted one; every codeword end carries
       the profile of its start; a change of the reported current tag is the
       newest commit
     - ``crs_rx_front``
     - ``GF_M`` = 2, ``BEAT_SYMS`` = 2, ``N_MAX`` = 31
     - bmc, 24 cycles
     - pass
     - 265 s
   * - A message adopts the newest committed profile at the transfer of its
       first symbol, an idle encoder adopts it at once, and the profile does
       not change inside a message; the pending register always holds the
       newest commit; the reported tag and pending flag follow
     - ``crs_encoder``
     - small build
     - prove, k = 4
     - pass
     - 15 s

Run times are wall-clock times of one ``make formal`` run with ``JOBS=2`` on
the shared eight-core machine at a load average near 40, including
elaboration, which takes most of the time for ``crs_hdr_search``. The whole
run took 5 minutes of wall-clock time and 2 minutes 46 seconds of CPU time.

Environment assumptions
~~~~~~~~~~~~~~~~~~~~~~~

The harnesses constrain their free inputs as the surrounding units do.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Assumptions
   * - ``crs_delay_buffer``
     - The input row number starts anywhere and advances by one every cycle.
       The Chase read port is idle.
   * - ``crs_soft_queue``
     - Entries are allocated in order from any starting entry and fetched in
       the same order, with allocations and fetches at least ``CW_MIN_CYCLES``
       apart and at most 94 entries live, because every entry is fetched
       within 1,024 cycles of its allocation. Hard results and claims name live entries and
       hard results come at most every other cycle. The tagged entry gets at
       most one hard result and one merge for each allocation, a merge only
       after its allocation, and its hard result has left the hard-result FIFO
       before the entry is fetched, as the 128-cycle hard deadline ensures.
       Each merge port holds one merge until it is answered. The probe entry
       is 0 in reset and then stays or moves up by one each cycle, as the
       output stage drives it.
   * - ``crs_hdr_ctx``, ``crs_hdr_search``
     - The step limit is 1 to 760 and each extension limit at least 1, and
       both change only with a start.
   * - ``crs_rx_front``, ``crs_encoder``
     - The profile from the register block changes only with its commit
       pulse, which is what the ``crs_regs`` proof shows. Profiles have
       n ≥ ``CW_MIN_CYCLES``·``BEAT_SYMS`` (receive) or
       k ≥ ``CW_MIN_CYCLES``·``BEAT_SYMS`` − 32 (transmit), as the register
       block enforces.

Limits of the proofs
~~~~~~~~~~~~~~~~~~~~

The queue depth and the header sizes are package constants, so the soft queue
and the header search are proved at their full sizes. The receive front-end
proof is bounded, so it covers one or two codewords after reset. The cut
points remove the search's branch decisions, so that proof shows the counting
for any decisions, not the decisions themselves, and the descriptor array of
the queue is replaced by its write and read ports, which the harness watches.

The encoder and soft-queue harnesses read internal state. The encoder proof
reads the current and pending profile and the message count. The soft-queue
proof reads the descriptor port and, to make the induction close, asserts
invariants on the live, pending and merged bits, the hard-result FIFO, the
merge holding registers and the fetch pipeline. A change to those registers
needs the same change in the harness.

Most properties are also written as concurrent SVA in the unit's bound
checker, so they are checked in simulation at full size: exact latency, row
order and fill of the delay buffer; fetch latency, merge only into live
entries, no hard result over a merged entry and exclusive answers of the soft
queue; the step and extension limits of a context and the global count of the
header decoder; the commit pulses and profile hold of the register block; the
profile of a codeword end in the front end; and the profile adoption of the
encoder. The newest-profile rule of the front end and the extension count per
cycle of the search are checked only by the proofs.

Top-level soak
--------------

``test_small_soak`` runs one long random schedule on the small build from a
fixed seed. Profile commits to either direction or to both change n, t, eta,
soft enable and the H bank, and some commits are refused. Both banks are
programmed. Payload codewords carry up to t + eta errors, and hard failures come
in runs of at most four, each followed by 31 successes per failure of the run.
Headers are placed clear of the decoder's busy window, inside it and right
after another header, so that decodes, timeouts and overruns all occur.
Codewords hold up to eight idle cycles, the transmit side runs with random
input gaps and ``m_axis_tx_tready`` backpressure, and ``rst_n`` alone and
``presetn`` alone are each asserted five times in mid-traffic, with a receive
beat waiting and an APB access queued for the first cycle after each release.
Every output, status field, tag, counter and latency is compared with the
model. The transmit output is compared over each stream between ``rst_n``
assertions, and the Chase engine is taken as empty after ``rst_n``.

Receive strobes and transmit message starts are kept clear of the release of
``presetn``, and bank writes clear of profile changes, because the interface
specification does not fix the edges at which those take effect. The receive
beat that the design still releases at the first edge of each ``rst_n`` is set
aside and reported, and is listed among the known issues.

Coverage
--------

Every bench is built with Verilator line and user coverage, so the figures
come from the same builds and runs as ``make test``. ``make coverage`` merges
the data files of the last ``make test`` and reports, per module of the
shipped RTL, covered lines and covered branch arms. Lines that only run at
elaboration (constant functions) are excluded, each with its reason in
``dv/coverage_report/exclusions.tsv``. ``crs_rsfec_top`` contains only
continuous assignments and instances, which Verilator does not instrument, and
is listed in ``dv/coverage_report/misses.tsv`` for that reason.

The cover points are SVA ``cover property`` statements named ``cp_*`` in the
bound checkers, and ``make coverage`` fails when any of them has no hit.

.. list-table:: Cover points
   :header-rows: 1

   * - Cover point
     - Checker
     - Corner case
   * - ``cp_split_switch``
     - ``crs_rx_front_chk``
     - a codeword ending mid-beat next to a profile switch
   * - ``cp_t_errors``, ``cp_t_plus_one_errors``
     - ``crs_chien_forney_chk``
     - exactly t errors corrected, and a solver length of t + 1
   * - ``cp_root_past_n``
     - ``crs_chien_forney_chk``
     - a locator with fewer roots inside the shortened length than its degree
   * - ``cp_equal_scores``
     - ``crs_chase_chk``
     - two valid Chase candidates with equal scores
   * - ``cp_reset_full_queue``
     - ``crs_chase_chk``
     - ``rst_n`` while all four Chase contexts hold work
   * - ``cp_abort_nodata``, ``cp_soft_timeout``
     - ``crs_rx_out_chk``
     - an abort that leaves as a ``nodata`` beat, a soft timeout at release
   * - ``cp_hdr_global_limit``
     - ``crs_hdr_dec_chk``
     - a header search at the global limit of 4,096 extensions
   * - ``cp_counter_saturated``
     - ``crs_regs_chk``
     - a counter at saturation
   * - ``cp_commit_at_start``, ``cp_commit_back_to_back``
     - ``crs_rx_front_chk``
     - a commit in the cycle of a codeword start, and a commit while an
       earlier one is still pending

Over one complete ``make test``, 3,388 of 3,396 lines (99.8 %) and 4,061 of
4,094 branch arms (99.2 %) were covered, and every unit is above 90 % of both.
The lowest are ``crs_hdr_dec`` (97.8 % of lines, 95.9 % of branches),
``crs_soft_queue`` (96.4 % of branches) and ``crs_bm`` (96.6 % of branches).
All 12 cover points were hit, the rarest ``cp_reset_full_queue`` once and
``cp_t_plus_one_errors`` three times (``make coverage``).
