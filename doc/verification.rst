Verification
============

The design is checked by simulation and by formal proofs. The unit benches,
the model self-tests and the top-level cocotb tests run under ``make test``
with the bound checkers (``rtl/chk/crs_*_chk.sv``) enabled. The mutant run
(``make mutants``) measures how well those tests catch injected faults. The
formal proofs run under ``make formal`` and cover the properties that random
traffic reaches least often: queue entry lifetimes, exact delay, search limits
and profile handoff.

Tests are named below by their pytest node (file and function), with the
cocotb case in parentheses where a node runs several. Unit benches are named
by their file in ``dv/units``, and every build of a unit bench runs under
``make test``.

Every bench starts from Verilator's random initial values, with seed 1 unless
``CRS_SIM_SEED`` gives another. Each testbench drives its resets high and then
low before the clock starts, because a reset pin whose random value is already
low gives no falling edge, and the flops behind it would keep their random
state until the first clock edge. The first evaluation in Verilator can still
show a clock edge at time zero, before the testbench drives any pin, because an
input port and its copy inside the design start with separate random values.
Every checker therefore holds its assertions and cover points until it has
sampled its reset low at a clock edge after time zero. From then on the checks
are unchanged, in later resets as well.

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 25 55 20

   * - Corner case
     - Tests
     - Cover point
   * - A codeword ending mid-beat next to a profile switch
     - ``test_top.py::test_large_split_switch`` (six codewords, each ending
       mid-beat beside a start under a profile of other n, t and eta, with
       errors next to the split), ``test_top.py::test_large_profile_switches``
       and ``test_small_profile_switches`` (random commits under full-rate
       traffic), ``test_rx_front.py`` (``split_and_straddle``,
       ``adoption_timing``, ``split_between_depths``, with a block of one
       depth ending beside a block of another)
     - ``cp_split_switch``, ``cp_split_depths``
   * - Exactly t and t + 1 errors
     - ``test_top.py::test_large_errors`` and ``test_small_errors``
       (``random_errors``, with 0, t, t + 1 and t + 2 errors under every
       profile), ``test_bm_large.py`` and ``test_bm_small.py``
       (``full_rate``, 0 to t + 2 errors), ``test_chien_forney_large.py``
       (``line_rate``, t errors at both ends of a codeword)
     - ``cp_t_errors``, ``cp_t_plus_one_errors``
   * - Miscorrection to a position past the shortened length
     - ``test_top.py::test_large_errors`` and ``test_small_errors``
       (``miscorrection``, words within t of a full-length codeword that is
       nonzero past n, for t = 16, 8, 3 and 1, each released unchanged with
       ``uncorr``), ``test_chien_forney_large.py`` (``special_cases``),
       ``test_model.py::test_decode_miscorrection_past_n``
     - ``cp_root_past_n``
   * - Equal-score Chase candidates
     - ``test_top_chase.py::test_large_corners`` and ``test_small_corners``
       (``equal_scores``, a tie won by the lower pattern and a near tie won by
       the lower score), ``test_chase_engine.py`` (``special_cases``),
       ``test_chase_model.py::test_equal_scores``
     - ``cp_equal_scores``
   * - Two Chase failures close together, the second winner solved as the
       first one's walk ends
     - ``test_top_limits.py::test_reduced_rescue`` (``limit_close_failures``,
       on the reduced build, pairs of failures that one flipped weak bit
       rescues with 0, 1 or 2 hard successes between them at full rate, each
       rescue released as the model gives it and without ``timeout``)
     - none
   * - A transmit message ending on a beat boundary with a commit pending
       and no input after it
     - ``test_top.py::test_large_profile_tx_status_after_end`` (``STATUS``
       read from the end edge to five edges after it, then the next message
       checked for the committed profile),
       ``test_top.py::test_large_profile_tx_message_end`` (the same with the
       reads starting two edges after the commit),
       ``test_model.py::test_tx_adopt_at_message_end`` and
       ``test_status_commit_edges``
     - none
   * - The transmit output rate after input gaps and output stalls
     - ``test_top.py::test_large_tx`` and ``test_small_tx``
       (``output_rate``, 16 trials of random input gaps, output stalls and
       commits at I = 1, 2 and 4, each ending in continuous input with
       ``m_axis_tx_tready`` high. Every run of edges from T on with both
       high must carry a transfer at every edge from T + N, where N is the
       latency of a beat into an empty encoder, and every beat is compared
       with the model)
     - none
   * - A header whose last beat comes at the end of the decode before it
     - ``test_top_header.py::test_large_busy_edge`` and ``test_small_busy_edge``
       (pairs of headers, the second ending from three edges before to two
       edges after the end of the first one's decode, and on the small build a
       three-beat header whose strobe comes five edges before its last beat)
     - none
   * - A header while a profile with I = 2 or 4 is in force
     - ``test_top_interleave.py::test_large_headers_in_blocks`` and
       ``test_small_headers_in_blocks`` (``headers_in_blocks``). 4-way blocks
       carry (15,9) headers between them and 2-way blocks (31,27) headers from
       the other bank, at full rate with idle cycles inside blocks and
       headers, while the transmit side runs under backpressure. Headers are
       decoded, busy and overrun, one adopts the 2-way profile and one aborts
       a 4-way block. On the small build a header ends in the beat where a
       block starts and another is aborted by a block strobe. Three blocks
       need the Chase engine, the last two with a header between them.
     - none
   * - A full soft queue under reset
     - ``test_soft_queue.py`` (``reset_with_full_queue``, ``rst_n`` with all
       256 entries live, a merge held and a fetch in flight),
       ``test_top_chase.py::test_large_corners`` and ``test_small_corners``
       (``reset_queue``, ``rst_n`` while all four Chase contexts hold work)
     - ``cp_reset_full_queue``

A codeword end adopts a pending profile at the edge after its last symbol, so
a read three edges after the end is the first to show it. A transmit commit
shows in ``STATUS`` one edge later than a receive commit of the same edge, and
a transmit commit at the edge of a message's last symbol therefore shows
together with its adoption and never as pending.

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 25 50 25

   * - Invariant
     - Tests
     - Assertions and proofs
   * - Every output is a codeword or is flagged
     - ``test_top.py::test_large_errors`` and ``test_small_errors``
       (``random_errors`` checks every released payload codeword with galois,
       independently of the model, and ``miscorrection``), and the scoreboard
       of every top-level test, which checks every rescued word with galois
     - ``crs_rx_out_chk`` (no status both ``uncorr`` and ``rescued``)
   * - A soft decode never overrides a successful hard decode
     - ``test_chase_engine.py`` (claims only for eligible hard failures),
       ``test_top.py::test_large_errors`` (soft enable on every other profile,
       with 0 to t + 2 errors), ``test_top_chase.py`` (every beat of the soft
       traffic against the model)
     - ``crs_chase_chk`` (claims only for hard failures with soft decoding
       enabled and eta above zero, merges only into hard failures)
   * - Output order and latency are fixed
     - ``test_top.py::test_large_line_rate`` (every beat released after
       exactly 1,024 cycles), the scoreboard of every top-level test (the
       release edge of every beat), ``test_delay_buffer.py``
       (``random_rows_exact_latency``)
     - ``crs_delay_buffer_chk``, the in-order allocation and fetch of
       ``crs_soft_queue_chk``, the ``delay_buffer`` proof
   * - The sequential search stops within its limit
     - ``test_top_header.py::test_large_search_corners`` and
       ``test_large_worst_case``, ``test_hdr_dec.py`` (``full_limit``,
       ``deadline_abandon``), ``test_header.py::test_limits_hold``,
       ``test_global_limit_stops_every_context`` and
       ``test_step_limit_stops_search``
     - ``crs_hdr_ctx_chk``, ``crs_hdr_dec_chk``, the ``hdr_ctx`` and
       ``hdr_search`` proofs

The second invariant is asserted where the Chase engine decides to take a
codeword. ``crs_chase_chk`` keeps the failure flag and profile of the last hard
result of every queue entry and requires a failed hard decode with soft
decoding enabled and eta above zero for every claim, and a failed hard decode
for every merge. The soft queue writes any merge it is given, so its own
checker does not repeat the rule.

Resets
------

Each reset is asserted alone in mid-traffic, and an access is made in the
first cycle in which the port accepts one after the reset ends.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Reset
     - Alone in mid-traffic
     - First access after the reset
   * - ``rst_n``, receive
     - ``test_top.py::test_large_resets`` (``resets_rst_n``, twice in
       mid-codeword under a committed profile other than the reset one),
       ``test_top_chase.py::test_large_corners`` (``reset_queue``),
       ``test_top_header.py::test_large_reset_in_search``, and the unit
       benches of the front end (``reset_reload``), syndrome unit
       (``reset_in_flight``), delay buffer (``reset_in_traffic``), soft queue
       (``reset_with_full_queue``), Chase engine (``reset_in_flight``), header
       decoder (``reset_mid_search``) and output stage
       (``reset_then_passthrough``). ``test_small_rst_n_output``: ``rst_n``
       asserted in the cycle before a codeword's end beat leaves, which
       completes at the first edge of the reset and is counted
     - ``resets_rst_n``: a strobe waiting on the bus is accepted in the first
       cycle of ``s_axis_rx_tready`` and decoded under the last committed
       profile. ``test_large_reset_in_search``: the next headers wait on the
       bus for tready and decode normally.
       ``test_top.py::test_large_status_after_rst_n`` and
       ``test_small_status_after_rst_n`` (``status_after_rst_n``): with a
       commit pending on each side at the assertion, ``STATUS`` is read two
       edges after it and at every second edge from the first edge after the
       release (the second edge in the second reset), then ``CNT_CW``.
   * - ``rst_n``, transmit
     - ``test_top.py::test_large_tx_resets`` (``resets``, twice in
       mid-message under random backpressure and a committed profile other
       than the reset one, the second time while ``m_axis_tx_tready`` holds
       the output and a later commit is still pending),
       ``test_encoder.py`` (``datapath_reset``, three times in mid-message
       with backpressure)
     - ``resets``: ``s_axis_tx_tvalid`` is high from the release, and a
       message is transferred in the first cycle of ``s_axis_tx_tready``, at
       most four cycles after the release. No symbol of the broken message
       leaves after the assertion, and the next message is encoded under the
       last committed profile and checked with galois and reedsolo.
       ``datapath_reset``: a message is transferred in the first cycle of
       ``s_axis_tx_tready`` and encoded under the reloaded profile
   * - ``presetn``
     - ``test_top.py::test_large_resets`` (``resets_presetn``, asserted at a
       receive strobe), ``test_top.py::test_large_tx_resets`` (``resets``,
       in mid-message, which keeps its profile while the next message takes
       the reset profile), ``test_top.py::test_large_profile_presetn``,
       ``test_top.py::test_large_status_after_presetn``,
       ``test_top.py::test_large_profile_presetn_handover`` (eight pulses,
       each placing a receive strobe and a transmit message start at one edge
       from the first edge that samples the port high to seven edges after it,
       under a profile committed and adopted before the pulse),
       ``test_top_header.py::test_large_presetn_at_strobe``,
       ``test_regs.py`` (``presetn_mid_traffic``), ``test_hbank.py``
       (``presetn_keeps_contents``)
     - ``resets_presetn`` and ``resets``: a read queued during the reset
       completes at the first edge of ``apb_pready``.
       ``test_large_presetn_ready_count``: that edge is exactly the sixth
       rising edge after the first edge that samples ``presetn`` high.
       ``test_large_status_after_presetn``: a
       ``STATUS`` read is the first access. ``test_large_profile_presetn_handover``:
       three ``STATUS`` reads queued during the reset, the first completing at
       the first edge of ``apb_pready``. ``presetn_mid_traffic``: an access
       in the first ready cycle. ``presetn_keeps_contents``: a bank write in
       the first ready cycle while a search holds the bank, refused.

Both orders of overlapping resets are run by
``test_top.py::test_large_presetn_inside_rst_n`` and
``test_large_rst_n_inside_presetn``.

``test_top.py::test_large_presetn_ready_count`` asserts ``presetn`` four times
with the block idle and counts the rising edges from the first edge that
samples it high to the completion of a read queued during the reset. The
block's release is the edge after that one, ``apb_pready`` stays low through
the fourth edge after the release, and the read must complete at the next
edge, the sixth of the count.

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

Every proof runs in ``prove`` mode, which is unbounded (k-induction).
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
       row number, sideband and symbols. Output rows advance by one, so none
       is lost or repeated, and no row is valid before ``LATENCY`` cycles after
       reset.
     - ``crs_delay_buffer``
     - ``LATENCY`` = 6, ``GF_M`` = 2, ``BEAT_SYMS`` = 1
     - prove, k = 10
     - pass
     - 3 s
   * - Each fetch returns one result ``FETCH_LATENCY`` cycles later. The
       probe reports the tagged entry live, with its depth, from its
       allocation (alone or as any codeword of a block) to its fetch.
       The fetch reads the tagged entry, whose last write is the merged result
       when a merge was acknowledged and the hard result otherwise. An
       acknowledged merge was written before the fetch, and nothing is written
       to a merged entry before it is allocated again. The timeout flag is set
       when the entry was claimed and not merged, and only then. The
       hard-result FIFO never holds more than three results.
     - ``crs_soft_queue``
     - 256 entries (fixed), 4-bit descriptor tokens
     - prove, k = 2
     - pass
     - 126 s
   * - A running context has taken fewer steps than its step limit, so it
       stops within the limit. It makes no more extensions than its limit and
       requests one only below it.
     - ``crs_hdr_ctx``
     - full datapath
     - prove, k = 4
     - pass
     - 32 s
   * - The global count stays at or below 4,096 and grows by the number of
       extensions that the 16 contexts make in the cycle, so one search makes
       at most 4,096 extensions. Every context stays within its limit.
     - ``crs_hdr_search``
     - 16 contexts, branch decisions cut
     - prove, k = 2
     - pass
     - 65 s
   * - A commit pulse follows every accepted APB write to ``COMMIT`` with the
       direction's bit set, and one follows reset, with no other pulse. A
       profile output changes only together with its pulse, and a committed
       profile has I of 1, 2 or 4 and I·n of at most 64·W.
     - ``crs_regs``
     - small build
     - prove, k = 3
     - pass
     - 10 s
   * - Every codeword or block start carries the newest profile committed
       before it, depth included, so a later commit replaces an unadopted one.
       A header start and end carry depth 1. Every end carries the profile of
       its start, each end that is not an overrun gets the next entries, I for
       a block, and a change of the reported current tag is the newest commit.
     - ``crs_rx_front``
     - ``GF_M`` = 2, ``BEAT_SYMS`` = 2, ``N_MAX`` = 31
     - prove, k = 2
     - pass
     - 5 s
   * - A message block of I·k symbols adopts the newest committed profile at
       the transfer of its first symbol, an idle encoder adopts it at once,
       and the profile does not change inside a message. The pending register
       holds the newest commit, and the reported tag and pending flag follow.
     - ``crs_encoder``
     - small build
     - prove, k = 4
     - pass
     - 20 s

Run times are wall-clock times of one ``make formal`` run with ``JOBS=4`` on
the shared eight-core machine, six cores of it busy with synthesis, layout and
tests, including elaboration, which takes most of the time for
``crs_hdr_search``. The whole run took 1 minute 52 seconds of wall-clock time
and 1 minute 9 seconds of CPU time.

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
     - Entries are allocated in order from any starting entry, one for a
       header and 1, 2 or 4 for a payload block, and fetched in the same
       order. Allocations are at least ``CW_MIN_CYCLES`` apart and at most 94
       entries are live. Fetches come in bursts of up to five consecutive
       cycles (a header and a four-way block behind it), and a burst starts at
       least ``CW_MIN_CYCLES`` cycles after the last fetch. Hard results and claims name
       live entries, and hard results come at most every other cycle. The
       tagged entry gets at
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
       n ≥ ``CW_MIN_CYCLES``·``BEAT_SYMS`` and I·n ≤ 64·``BEAT_SYMS`` with
       I of 1, 2 or 4 (receive) or
       k ≥ ``CW_MIN_CYCLES``·``BEAT_SYMS`` − 32 and an interleave depth of 1,
       2 or 4 (transmit), as the register block enforces.

Limits of the proofs
~~~~~~~~~~~~~~~~~~~~

The queue depth and the header sizes are package constants, so the soft queue
and the header search are proved at their full sizes. The cut points remove
the search's branch decisions, so that proof shows the counting for any
decisions, not the decisions themselves, and the descriptor array of the queue
is replaced by its write and read ports, which the harness watches.

The encoder, soft-queue and front-end harnesses read internal state. The
encoder proof reads the current and pending profile and the message count. The
soft-queue proof reads the descriptor port and, to make the induction close,
asserts invariants on the live, pending and merged bits, the hard-result FIFO,
the merge holding registers and the fetch pipeline. The front-end proof closes
with these invariants:

* The profile-load, status and valid flags of every stage agree with the
  number of cycles since reset, and a start or rejected strobe in stages 2 to
  4 is on a valid beat.
* The pending profile, or the current one when none is pending, is the newest
  commit, and the reported tag and pending flag match them.
* A start in stage 2 or 3 carries the profile that was newest at its strobe.
  The span of a start in stage 2 is at least ``CW_MIN_CYCLES``·``BEAT_SYMS``
  symbols, so it cannot end in its first beat.
* The open flag and open profile of stage 2 equal the harness's own open
  codeword advanced by the rows in stages 4 and 3, and every end in stage 3 or
  4 closes an open codeword with its profile.

A change to those registers needs the same change in the harness.

Properties in the bound checkers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The checkers run in every simulation at full size. The table lists, for each
proof, which of its properties a checker also asserts as concurrent SVA.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Proof
     - Also asserted in the checker
     - Proved only
   * - ``delay_buffer``
     - ``crs_delay_buffer_chk``: exact latency, row number, sideband and
       symbols of every row, row order, no row before ``LATENCY`` cycles
     - none
   * - ``soft_queue``
     - ``crs_soft_queue_chk``: one result per fetch after ``FETCH_LATENCY``,
       probe answer equal to the entry state, merges only into live entries,
       no hard result over a merged entry, a merge that meets a fetch
       dropped, exclusive acknowledge and drop, the descriptor that a fetch
       returns (the last write to the entry), an acknowledged merge written
       no later than the cycle of the fetch, the timeout flag set exactly
       when the entry was claimed and not merged
     - none (see below)
   * - ``hdr_ctx``
     - ``crs_hdr_ctx_chk``: step limit, extension limit, a request only below
       the extension limit
     - none
   * - ``hdr_search``
     - ``crs_hdr_dec_chk``: global count at most 4,096 and grown by exactly
       the extensions of the cycle, each context count up by at most one a
       cycle. ``crs_hdr_ctx_chk``: each context within its limit
     - none
   * - ``regs``
     - ``crs_regs_chk``: one pulse per accepted commit and one after reset,
       profile outputs held between pulses, committed depths within the
       block limit
     - none
   * - ``rx_front``
     - ``crs_rx_front_chk``: the profile of a codeword end equals that of its
       start, the newest commit at every start (depth 1 for a header), a
       change of the reported tag to the newest commit, I entries for each
       block
     - none (see below)
   * - ``encoder``
     - ``crs_encoder_chk``: adoption at a message's first symbol and while
       idle, profile held inside a message, the pending register (or, with
       nothing pending, the current profile) equal to the newest commit, the
       reported tag and pending flag one cycle behind the profile registers
     - none

The checkers keep their own records instead of following one tagged item. The
delay-buffer checker keeps the symbols of each row by row number, and the
soft-queue checker keeps, for each of the 256 entries, the descriptor last
written, the claim and merge flags and whether the hard result has left the
hard-result FIFO. The front-end and encoder checkers keep a copy of the newest
commit, taken from the register block's profile at each commit pulse and at
the first edge after ``rst_n``, which is what the proofs assume of the
register block. The soft-queue bench drives no header merges, so the
soft-queue checks of header merges run only in the top-level tests.

Two checks are narrower than their proofs. The soft-queue checker compares the
fetched descriptor only when the entry has an acknowledged merge or its hard
result has left the hard-result FIFO, because the proof assumes that the hard
result leaves the FIFO before the fetch, and a fetch of an entry without a
result returns no defined descriptor. The front-end checker does not check the
first tag copy after ``rst_edge_n`` is released, because the proof ties both
resets together and that copy shows the current profile, which need not be the
newest commit yet.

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
``presetn``, and bank writes clear of profile changes after ``presetn``,
because the edge at which the reset profile is handed over is not pinned down
by a directed case. A receive beat that completes at the first edge of an
``rst_n`` pulse is compared with the model and counted like any other.

Bank in-use edge
----------------

The cases of ``dv/tests/top_banks.py`` program bank 0 with the (15,9) header
code under a receive profile that names it, and then write the bank once at
each of several edges around the point e where the receive side stops naming
it. The abort cases use the (31,27) code instead, because a header must span
two beats of the small build to be aborted. Every write and its read-back, with ``STATUS``, is compared with the
model, and the bank and profile are restored before the next write.

A write at edge r sees the adoptions of edge r − 2. A codeword end at e adopts
at e + 1, so a write is refused up to e + 2 and taken from e + 3. A strobe in
the beat of the end adopts at e, and a write is then taken from e + 2. Around
a header's start every write is refused.

After a header's last beat, every write is checked against the last refused
edge of the interface specification (section H bank registers). For a decoded
header that edge is E + 5, where E is the end of its decode, and the writes
complete from E − 2 to E + 10. The cases of an ``rst_n`` pulse inside a search
and of headers released with ``timeout`` or as an overrun place writes from
one edge before their last refused edge to one or two edges after it. An
aborted header is last refused at A + 5, where A is the edge of the abort, and
its writes complete from A + 4 to A + 7.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Test
     - Point e
     - Write
   * - ``test_top.py::test_small_bank_in_use_strobe``
     - end of a codeword that adopts a committed profile without the bank,
       with the next strobe in the same beat
     - ``CTRL`` valid cleared
   * -
     - a header strobe with a commit of a profile without the bank at the same
       edge, which the header does not adopt (the header's own end adopts it
       at e + 1, so the profile holds the bank for writes through e + 2, and
       the search holds it from e + 2)
     - ``CTRL`` valid cleared
   * - ``test_small_bank_in_use_idle_end``
     - the same codeword end with idle cycles after it
     - ``CTRL`` valid cleared
   * -
     - the same codeword end after ``presetn``, which leaves the bank invalid
       and the reset profile pending
     - spare row word
   * - ``test_small_bank_in_use_search_end``
     - the end E of a header's decode, with the commit at the strobe or with
       ``presetn`` during the search, the write completing at E − 2, E + 2,
       E + 4, E + 5, E + 6, E + 7 and E + 10
     - ``CTRL`` valid cleared, spare row word
   * -
     - the first edge R of an ``rst_n`` pulse inside a search, the write
       completing at R − 1 to R + 2
     - ``CTRL`` valid cleared
   * -
     - the last beat L of a header released with ``timeout`` behind a search
       on bank 1, the write completing at L + 5 to L + 7, and of an overrun
       header 10 cycles after a header on bank 0, at L + 4 to L + 6
     - ``CTRL`` valid cleared
   * - ``test_top.py::test_small_bank_in_use_abort``
     - the edge A at which a header is aborted, by a payload strobe at symbol
       0 of its second beat or in the ninth idle cycle after its first beat,
       with a commit of a profile without the bank at the header's strobe,
       which the abort adopts
     - ``CTRL`` valid cleared

Around a header strobe, two APB transfers cannot complete at adjacent edges,
so for writes at e − 1 to e + 1 the commit follows the write by two edges
instead of completing at e. The spare row word lies past the 60 columns of the
code, so it is stored and read back but never searched.

Bank words and size limits
--------------------------

``test_top_limits.py`` runs on the reduced build, and its ``build_register``
case on the small and large builds as well. ``BUILD`` and ``LIMITS`` are read
against the model's values of the build parameters, and writes to them must
leave them unchanged without PSLVERR. ``test_reduced_limit_above_contexts``
writes ``LIMIT_y`` for every y from ``HDR_CONTEXTS`` to 15 on a free bank, a
valid bank, a bank named by the receive profile, and a bank that only a
header search holds after ``presetn`` has cleared its valid bit. Each write
must complete with PSLVERR exactly when the bank is valid or in use and read
back as zero, and every other mapped word of the bank must read as written.

``test_top_header.py::test_small_bank_presetn`` writes row words and every
descriptor word of both banks, bank 0 valid and bank 1 not, makes a write to
the valid bank that is refused, and asserts ``presetn`` alone. Each word is
read before and after the reset and must equal the last accepted write with
its unused bits zero. Both valid bits must be clear after the reset, and
``CTRL`` alone must make bank 0 valid again.

``test_top_header.py::test_large_bank_rules`` and ``test_small_traffic``
(``ctrl_upper_bits``) write ``CTRL`` with bit 0 clear and one or more of bits 1
to 31 set, to both banks before any of their words is written and to bank 1
with a legal descriptor. Every write must complete without PSLVERR and leave
the bank invalid in ``CTRL`` and ``STATUS``. A write of ones without byte 0
must leave valid as it was, and a write of 0xFFFFFFFE must clear a valid bank.
No word of bank 0 is written, because ``bank_and_traffic`` expects a refusal
when it sets valid on that bank before programming it.

``test_top_header.py::test_large_search_corners`` and ``test_small_search``
(``step_limit_rebank``) run a search of about 600 cycles on an RS(7,3) bank
with S = 760, then clear the bank, write S = 20 and L_0 = 5 and make it valid
again before the next header. ``crs_hdr_dec_chk`` must hold the second search
to the limit of its own bank.

``test_top_header.py::test_large_busy_edge`` and ``test_small_busy_edge``
(``unused_rows``) fill rows 12 to 23 of an RS(7,3) bank with nonzero words and
send clean header codewords that fail the parity of some of those rows. Each
header ends 12 cycles after the end of the previous decode by D = 3, so a
header whose check took the unused rows would be searched, and the next one
would be released with ``timeout``. ``unused_rows_random`` does the same with
a random code and random settings on each bank, random words in the unused
rows and in the unused columns of the used rows, and clean and noisy headers.

Elaboration checks
------------------

``test_elab_limits.py`` elaborates the reduced build with slang, once as given
and once for each size relation with one parameter broken (the replay, tags
and picks of the root search, the Chase queue and the Chase contexts), and
expects elaboration to stop with that relation's message and no other.
``dv/units/regs/test_regs_elab.py`` breaks each commit rule in the reset
profile of ``crs_regs`` in slang and in Verilator, checks that the edge of
each rule still elaborates, breaks the rules that ``RESET_N`` and ``RESET_K``
can reach through ``crs_rsfec_top``, and elaborates the three builds of the
Makefile.

Errors and erasures
-------------------

The feature is checked in the model, in the benches of its units and in the
top-level tests of ``test_top_erasure.py``. ``dv/model/test_erasure.py`` checks
every hard result of the model's errors-and-erasures decoder against a
decoder written independently in the test (field tables from galois, a
textbook solver on the Forney syndromes and a direct solve of the errata
values) and, on GF(2^8), against reedsolo's erasure decoding where it finds a
codeword. It covers 2ν + ρ = 2t at several splits, one symbol past the bound,
ρ = 2t − 2 with two errors whose last Forney syndrome is zero, erasures on the
first, the last and the parity symbols, marked symbols that are correct, the
rule that uses or drops a codeword's erasures, Chase decoding with erasures
against a reference Chase, and the burst order rules of the interface
specification. Without marks the new decoder must give the result of the
errors-only decoder on 300 random words per field. The receive and register
models are checked with marks as well: a 2-way block with a line burst of 2·2t
symbols and one with a burst a symbol longer, marks under ``ers_max`` 0, a burst
closed by ``rst_n``, the zeroed confidences of marked header symbols, the
counters ``CNT_ERS`` and ``CNT_ERS_DROP`` with their clear bits, the marker
interrupt and the commit rule on ``ers_max``.

The top-level environment drives the burst marks of ``s_axis_rx_tuser`` from
marks placed on stream symbols, so a burst can run over beats, idle cycles,
codewords and blocks. The scoreboard feeds every accepted beat with its marks
to the model, and compares ``eop_ers`` and ``mark_err`` of every output beat
with it, as it does every other field. The erasure tests also read
``CNT_ERS`` and ``CNT_ERS_DROP`` with the other counters and ``IRQ_STATUS``
after every case, and enable the marker interrupt, so the ``irq`` pin is
compared as well. Each case below runs on both fields, except
``block_lock_erasures``, which runs on the large one only.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case (``test_top_erasure.py``)
     - Stimulus and checks
   * - ``target1_erasures``
     - Blocks back to back at full rate with split beats under 24 commits
       that change ``ers_max``, t and I, a marked line burst in four blocks of
       five, unmarked errors within 2ν + ρ ≤ 2t and some bursts past it. No
       input stall, every beat released exactly 1,024 cycles after it
       arrived, every codeword compared with the model.
   * - ``target2_erasures``
     - Codewords with 2ν + ρ = 2t + 2 whose one weak unmarked error Chase
       must flip, at I = 1 in runs of four and at I = 4 four in one block,
       each run followed by 124 codewords that decode. The marked symbols
       have confidence 0, so a list that holds them is caught. Every rescue
       of the model must be released bit for bit and within the window.
   * - ``block_lock_erasures``
     - The four codewords of one 4-way block (n = 768, t = 16, eta = 5)
       each take ρ = 28 or 29 from one marked line burst of 4ρ symbols,
       ⌊(2t − ρ)/2⌋ unmarked errors with every bit at confidence 3 and one
       to five weak unmarked errors. Each codeword is drawn until its hard
       decode fails and the model's Chase rules rescue it. Four such blocks,
       each followed by 32 blocks that decode, must give 16 codewords
       released with ``rescued`` and without ``timeout``, equal to the
       model's words, which holds only when the block's last merge arrives
       before its entries are fetched.
   * - ``hard_corners``
     - ρ = 2t alone, 2ν + ρ = 2t as 32 + 0, 30 + 1 and 20 + 3 (t = 13), also
       against reedsolo's erasure decoder, 2ν + ρ = 2t + 1, line bursts of
       I·2t at I = 1, 2 and 4, marked symbols that are correct, erasures on
       the parity symbols, on symbol 0 and on symbol n − 1, ρ = ``ers_max``
       + 1 and five runs (both dropped), and ρ = 2t − 2 with two errors whose
       last Forney syndrome is zero.
   * - ``marks_framing``
     - Bursts across the beat of a split, across idle cycles and across the
       boundary of two 2-way blocks, both accepted same-beat orders, every
       kind of marker error (an index of W and of 63 among them), and a
       burst open across a block aborted by a strobe and one aborted by idle
       cycles.
   * - ``rst_n_burst``
     - ``rst_n`` alone with a burst open, and a beat with an end mark
       accepted in the first cycle after the release, which is a marker
       error.
   * - ``ers_commits``
     - Commits that switch ``ers_max`` between 0 and 2t under traffic and
       while idle, each taking effect within two codeword times, two
       commits with ``ers_max`` above 2t refused, and bursts across each
       switch followed by a marked and an unmarked codeword.
   * - ``marked_headers``
     - Marked header symbols under ``ers_max`` 0 and above zero, and a
       burst that opens in a header and ends in the unused tail of its beat.
   * - ``dropped_rescue``
     - Codewords with ρ above ``ers_max`` whose Chase decode needs a weak
       marked symbol in the list of least-reliable symbols.
   * - ``ers_max_zero``
     - Marked bursts under profiles with ``ers_max`` 0 at I = 1, 2 and 4.
       The model must give the same output as without the marks.

The bench of ``crs_rx_marks`` (``dv/units/rx_marks``) drives random marks,
both accepted and both rejected same-beat orders, stray marks, indices of W or
more, bursts held over many beats and idle cycles and ``rst_n`` with a burst
open, at 48, 16 and 4 symbols a beat, and checks every mark bit, the burst
state and the marker error of every beat against the model's burst tracker.
The bench of ``crs_erasure`` (``dv/units/erasure``) checks the erasure
locator and the Forney syndromes against galois polynomials for t from 1 to
16 and ρ from 0 to 2t in up to four runs, with codewords every 11 cycles, gaps
and resets in mid-traffic. The bench of ``crs_key_equation``
(``dv/units/key_equation``) checks Ω = Λ·T mod x^2t against galois products
of random polynomials and of the model's decodes with erasures, and checks
that the errata values from the unit's output give back the sent codeword.

The bench of ``crs_rx_runs`` (``dv/units/rx_runs``) drives beats with framing
marks as ``crs_rx_front`` gives them and compares the results of every block
with the runs that the model finds in each codeword's marks
(``codeword_marks`` and ``runs``), saturated as the unit gives them, at a
fixed latency. Blocks of depth 1, 2 and 4 start at any index. They follow each
other back to back with split beats, or with idle cycles, aborts by a strobe,
by a rejected strobe or by a ninth idle cycle, and headers between them, with
resets in mid-traffic, on both fields. The mark bits come from bursts of the
model's burst tracker, which run across beats, idle cycles and blocks, and
from marks placed in a block: one run of exactly 32 symbols in every codeword
(also at its first and last symbols), 33 to 35, four to six runs, runs at the
first and last symbols, dense random marks and line bursts of up to I·2t
symbols.

The bench of ``crs_chien_errata`` (``dv/units/chien_errata``) gives the unit Λ,
Ω and the error roots of the model's decodes with erasures at t from 1 to 16:
2ν + ρ = 2t at several splits, one error past the bound, marked symbols
received correctly, erasures on the first, the last and the parity symbols,
words without errors, and erasures dropped. The expected value at every
position is computed from the model's field arithmetic, and it must equal the
model's own value wherever the model decodes. Λ and Ω built to break each rule
that the unit decides are added: a root on an erased symbol, a double root, a
zero value at a root and more roots than 2t − ρ leaves room for, and roots next
to each end of a run, which must raise no flag. Codewords
come every 11 cycles with their roots soon after, with gaps between codewords
and between roots, with resets in mid-traffic, and at full load (32, 31, 26
and 16 positions at t = 16), where the time from a codeword's last input to
its result must not grow. It runs on GF(2^10), on GF(2^8), and on GF(2^8) with
FCR = 0, t up to 8, two positions and one root a cycle.

Soft overload
-------------

``test_top_chase.py::test_large_overload`` and ``test_small_overload`` give a
hard failure to every payload codeword of runs of 64 and 24, with a header
after each codeword that spends all 4,096 extensions. Every header is compared
with the model exactly, decoded or released with ``timeout`` by the rule of the
interface specification (section Header codes). A failure is released as the
model's Chase result or as a timeout, except the first four after an idle
engine, which must finish.

A result that reaches the soft queue after its entry has been fetched is
dropped there (``cp_merge_after_lock``), but the budgets keep it from happening
at the top level. A Chase context is taken only when its codeword's hard
result arrives, and it shares the solver lanes with at most three earlier
contexts, so it is free within 940 cycles of its codeword's end (Chase engine
document, section Cycle budget), and the entry is fetched about 980 cycles
after that end. The header decoder abandons a search at its deadline, which
leaves room before the fetch (header decoder document, section Cycle budget),
and a legal bank ends every decode well before it. The case is therefore
checked by the soft-queue bench alone (``test_soft_queue.py``,
``merge_fetch_meeting``), and the overload runs leave the cover point at zero.

Coverage
--------

Every bench except the large top-level build is built with Verilator line
and user coverage, so the figures come from the same builds and runs as
``make test``. The large top-level build is left uninstrumented because its
build is the longest of the suite. Merged without its data, the coverage of a
full run kept every covered line and every cover point hit and lost two of
4,768 covered branch arms. ``make coverage`` merges
the data files of the last ``make test`` and reports, per module of the
shipped RTL, covered lines and covered branch arms. Lines that only run at
elaboration (constant functions) are excluded, each with its reason in
``dv/coverage_report/exclusions.tsv``. A unit allowed to stay under the goal
would be listed with its reason in ``dv/coverage_report/misses.tsv``, which
lists none.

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
   * - ``cp_abort_nodata``, ``cp_soft_timeout``, ``cp_block_end``,
       ``cp_block_abort``
     - ``crs_rx_out_chk``
     - an abort that leaves as a ``nodata`` beat, a soft timeout at release,
       the end of a four-way block, the abort of an interleaved block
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
   * - ``cp_split_depths``, ``cp_block_four``
     - ``crs_rx_front_chk``
     - a block ending beside the start of a block of another depth, and the
       end of a 4-way block
   * - ``cp_merge_after_lock``
     - ``crs_soft_queue_chk``
     - a Chase result dropped because its entry was fetched first

Over one complete ``make test`` with errors-and-erasures decoding linked in,
4,947 of 4,957 lines (99.8 %) and 5,898 of 5,948 branch arms (99.2 %) were
covered, and every unit is above 90 % of both. The lowest are
``crs_chien_forney`` (97.7 % of lines), ``crs_hdr_search`` (95.5 % of
branches) and ``crs_bm`` (96.8 % of branches). All 64 cover points of the
bound checkers were hit, the rarest ``cp_reset_full_queue`` once,
``cp_t_plus_one_errors`` and ``cp_block_longest_span`` three times each, and
of those added with erasures ``cp_root_on_erasure`` eight times
(``make coverage``). The table above lists the cover points of the first
release; those of errors-and-erasures decoding are named in the checkers.
