Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each row below is a case that broke the plan, the fix
that was taken, and the test or run that now covers it.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - Idle input cycles inside a codeword stretch its span, so a Chien replay
       sized without gaps starts before the locator exists, and a Chase lane
       walking confidence rows without valid bits shifts every later position
       by W.
     - high
     - At most 8 idle cycles inside a codeword (a ninth aborts it), budgets sized
       for 23 beats plus 8 idle cycles, row valid and mark bits in both delay
       arrays, Chien replays the framing itself.
     - ``test_top.py::test_large_idle`` (random idle cycles up to 8, and a
       codeword with 9 aborted), ``test_rx_front.py`` (``ninth_idle_cycle``)
       and ``test_chase_engine.py`` (``random_rescue`` and ``burst_budget``,
       Chase decodes with up to 8 idle rows per codeword against the model)
   * - A header starts at symbol 0, so it always ends one cycle after the
       payload before it, and a common end-spacing rule made every header an
       overrun. Headers also went through the RS hard path.
     - high
     - The spacing rule applies per kind, headers bypass syndrome, solver, Chien
       and LRS, the queue holds 256 entries (at most 94 + 94 live).
     - ``test_top_header.py::test_large_traffic`` (a header right after a
       payload at full rate, every header decoded, and an alternating pattern
       that fills the queue to its bound) and ``test_top.py::test_large_framing``
   * - Profiles with n < 11·W end codewords 5 or 6 cycles apart against a solver
       that takes one every 11 cycles.
     - high
     - Commit refuses n < 11·W with PSLVERR.
     - ``test_top.py::test_large_commit_rules`` (n = 11·W − 1 refused,
       n = 11·W accepted and decoded at line rate) and ``test_regs.py``
       (``commit_rules``)
   * - A pending commit locked the shadow and the encoder adopted only at a
       message start, so an idle or stalled transmit side blocked receive
       reconfiguration.
     - high
     - A commit loads a pending register per direction and frees the shadow at
       once, each direction adopts at once while idle, a later commit replaces
       an unadopted one.
     - ``test_top.py::test_large_commit_latency``,
       ``test_large_profile_latency`` (transmit side idle, busy and held by
       backpressure) and ``test_large_profile_switches`` (random commits on
       both directions under full-rate traffic)
   * - Eight Fano contexts could not finish the limits that the bank check
       accepted, and equal best-path metrics were resolved by timing.
     - high
     - One context per sequence, every L_y within the per-context budget P, the
       sum within 4,096, ties to the better-ranked sequence.
     - ``test_hbank.py`` (``check_at_bounds``, every L_y at P and P + 1 and
       sums of 4,096 and 4,097) and
       ``test_top_header.py::test_large_search_corners`` (a search that spends
       all 4,096 extensions still merges before the lock, and equal best-path
       metrics against the model)
   * - The (15,9) header target is not shown reachable with a few hundred
       extensions per sequence.
     - high
     - Header settings are chosen by a model sweep against exact ML before the
       header RTL.
     - ``make header-target`` (98.39% agreement with exact ML, sweep table in
       the header decoder document)
   * - A split beat carried one profile, so at a switch the closing codeword
       could be decoded, checked and tagged under the new profile.
     - high
     - Every beat carries the closing and opening profiles with their marks, and
       each codeword's profile is latched at its start.
     - ``test_top.py::test_large_split_switch`` and the checker
       ``crs_rx_front_chk`` (profile at the end equals profile at the start)
   * - After ``rst_n`` alone the datapaths lost their adopted profile while the
       register block never offered it again.
     - high
     - Each datapath loads the last committed profile of its direction before
       its tready rises.
     - ``test_top.py::test_large_resets`` (``resets_rst_n``, ``rst_n`` alone in
       mid-traffic under a committed profile, and a strobe accepted in the
       first ready cycle carrying the right tag and decode) and
       ``test_encoder.py`` (``datapath_reset``)
   * - A reset asserting asynchronously in one domain changes flops that the
       running domain samples between edges.
     - medium
     - Flops that cross between the reset domains are reset by a copy that
       asserts on a clock edge, and codewords in flight keep their profile across
       ``presetn``.
     - ``test_top.py::test_large_resets`` and ``test_large_profile_presetn``
       (``presetn`` in mid-traffic and in the cycle of a receive and a
       transmit start, with and without a pending profile),
       ``test_large_status_after_presetn`` (the first access after
       ``presetn``), ``test_hbank.py`` (``presetn_keeps_contents``, a bank
       write in the first cycle after ``presetn`` while a search holds the
       bank, refused) and the ``regs`` proof of ``make formal``
   * - ``rst_n`` released while ``presetn`` was still asserted left the
       datapaths with a profile that the specification did not give them.
     - medium
     - The specification resets the committed profiles with the register
       block, because control state is reset and a power-up cannot be told
       from an overlap of the two resets.
     - ``test_top.py::test_large_rst_n_inside_presetn``
   * - Corrections stored as row and slot need 26 bits each, so 21 of them
       overflow the descriptor.
     - low
     - Corrections are stored as offsets from the codeword's first symbol.
     - ``test_top.py::test_large_errors`` (t corrections) and
       ``test_chase_engine.py`` (``special_cases``, t + η = 21 corrections
       from the Chase engine on the large build)
   * - With t = 1, syndromes (a, 0) give an inversionless locator a(1 + a·x) +
       a²·x = a of degree 0 with register length 1, so the word passed as clean
       and unflagged.
     - high
     - The solver returns its register length L, and a decode fails when L > t
       or deg Λ differs from L, in the hard path and the model.
     - ``dv/units/bm``, ``dv/units/chien_forney`` and the Chase bench (the
       t = 1 case), ``test_top.py::test_large_errors``
   * - A codeword closed by a framing error could have no output beat for its
       status (an idle cycle closing it, or a one-beat header closing a payload
       in the same beat as its own end).
     - high
     - Aborts have their own mark with tag and kind, independent of the end
       status, and an idle cycle that aborts leaves as a beat marked ``nodata``.
     - ``test_top.py::test_large_framing``
   * - Fano threshold steps cost cycles that the per-context budget P does not
       count, so a legal bank could time out in the RTL while the model decodes.
     - medium
     - Each context gets a step limit that counts forward and backward moves,
       threshold changes and path updates, applied identically in the model and
       the RTL and sized to finish before the lock.
     - ``dv/units/hdr_dec`` (every limit reached, merge time checked against
       the documented latency) and the concurrent assertions of
       ``crs_hdr_ctx_chk`` (extensions, steps and the global limit)
   * - A beat presented on ``m_axis_rx`` before ``rst_n`` was asserted still
       completed at the next rising edge, where the specification required the
       receive output to be low from the assertion.
     - low
     - The specification lets that beat complete at the first edge after the
       assertion and counts its events, because the output's valid flag is
       also the event of the counters, which asserts on an edge so that the
       register block never sees it change between edges.
     - ``test_top.py::test_small_rst_n_output`` (``rst_n`` asserted in the
       cycle before a codeword's end beat leaves, its status and the counters
       against the model) and ``test_small_soak``
   * - The specification did not say at which edge a bank write sees the
       receive side stop naming the bank, so a ``CTRL`` write one edge after
       the end of a codeword whose profile named the bank was refused by the
       design and taken by the model.
     - medium
     - A bank write that completes at edge r sees the receive side's current
       and pending profiles as a ``STATUS`` read does, as of the adoptions of
       edge r − 2 and earlier, and the committed profile at once. A header
       search holds its bank from its start strobe until its result is
       merged, and a write within a few edges of the end of a search can find
       the bank either way.
     - ``test_top.py::test_small_bank_in_use_strobe``,
       ``test_small_bank_in_use_idle_end`` and
       ``test_small_bank_in_use_search_end`` (``CTRL`` and row writes at each
       edge from e − 1 to e + 3 around a codeword end that adopts a profile
       without the bank, with the next strobe in the same beat, alone and
       after ``presetn``, and around the start of a header search, and writes
       before, inside and after the window around the end of a search) and
       ``test_model.py`` (``test_bank_in_use_edge_at_adoption``,
       ``test_bank_in_use_edge_of_header_search``,
       ``test_bank_in_use_around_search_end``)
   * - ``apb_pready`` was counted from the release of ``presetn`` at the port,
       which allowed the first access at the fifth edge after it, while the
       block releases its reset only at the second edge that samples the port
       high, so the first access completed two edges later than specified.
     - low
     - Both resets are released inside the block at the second rising edge
       that samples the port high, and ``apb_pready`` is low until the fourth
       edge after that release, so the first access completes at the sixth
       edge after the first edge that samples ``presetn`` high.
     - ``test_top.py::test_large_presetn_ready_count`` (four pulses with the
       block idle, the edge counted exactly) and
       ``test_small_presetn_pready``
   * - A ``STATUS`` read at the edge of an adoption, or two edges after a
       transmit commit, showed the profile still pending or not yet
       committed, because the specification did not say at which edge a read
       samples the datapaths' state.
     - low
     - A read that completes at edge r shows the adoptions and receive commits
       of edge r − 2 and earlier and the transmit commits of edge r − 3 and
       earlier, and an adoption at a codeword end takes place at the edge
       after its last symbol.
     - ``test_top.py::test_large_profile_tx_message_end``,
       ``test_large_profile_tx_status_after_end``,
       ``test_small_profile_latency``, ``test_model.py``
       (``test_status_commit_edges``)


Symbol interleaving
-------------------

The plan for interleaving was reviewed in the same way before its design work,
by a reviewer who had only the requirements and the plan.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A block strobe had to lie on a multiple of I. A switch from I = 1,
       n = 545 to I = 2, n = 544 puts the first 2-way block on lane 17, and
       every later block then lands on an odd lane too, so all traffic after
       the switch was lost, with the encoder itself sending the rejected
       blocks.
     - high
     - Blocks start at any index. Every unit latches r = start index mod I,
       lane l belongs to codeword (l − r) mod I, and all status slots go on
       the beat of the block's last symbol.
     - ``test_top_interleave.py::test_large_odd_switch_loopback`` and
       ``test_small_odd_switch_loopback`` (encoder output looped into the
       receiver across switches from odd n at I = 1 and 2, errors in every
       codeword, checked against the model), unit benches of the syndrome,
       Chien, LRS and output units on every start lane
   * - Four failing codewords in one 4-way block (n = 768, t = 16, eta = 5)
       need 128 patterns on 8 lanes. A lane solver of one stage of 2t
       iterations takes a pattern every 32 cycles, so the last merge landed
       after the block's lock and the fourth codeword timed out.
     - high
     - Each lane solver has two stages of t_max iterations, a pattern every 16
       cycles, and a pass reads the codeword's confidences from a per-context
       store at W a cycle, max(16, ⌈n/W⌉ + 3) cycles for any I.
     - ``test_top_interleave.py::test_large_chase`` and ``test_small_chase``
       (four failures in one 4-way block, two plus two across two 2-way
       blocks, every model rescue reproduced), ``test_chase_engine.py``
       (``block_budget``, the four-in-one-block burst against its lock)
   * - A block closed as a framing error or aborted gets no queue entries, and
       neither its I nor its tag reached the output, so codewords 1 to 3 of an
       aborted 4-way block left unflagged or under the next block's tag.
     - medium
     - The sideband of a block's start row carries its I with its tag, and the
       output stage reports the abort with the open block's tag and
       ``abort_ilv``, flagging all of its codewords.
     - ``test_top_interleave.py::test_large_framing`` and
       ``test_small_framing`` (abort, strobe inside a block and the idle-cycle
       limit of 2-way and 4-way blocks, each followed at once by a block of
       another I and tag, every status slot checked)

Errors-and-erasures decoding
----------------------------

The plan for errors-and-erasures decoding was reviewed in the same way before
its design work. Each row names the model test and the RTL tests that cover it.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A solver loaded with T_ρ to T_2t−1 alone ends with the high-order
       evaluator only. At t = 16, ρ = 20 and three errors every error value
       comes out right and every erasure value wrong, and nothing in the hard
       path catches it.
     - high
     - A key-equation stage after the solver multiplies out Ω = Λ·T mod x^2t
       from the full T, and the Chase winner pass uses it too.
     - ``test_erasure.py::test_bound_splits`` (model against an independent
       decoder and reedsolo, ρ = 2t, 2t − 2 with one error, 2t − 6 with
       three); the unit benches of ``crs_key_equation`` and
       ``crs_chien_errata`` (every error and erasure value at 2ν + ρ = 2t
       against the model's); ``test_top_erasure.py::test_large_hard_corners``
       and ``test_small_hard_corners`` (ρ = 2t, 20 + 3 errors and 30 + 1 on
       the large build, the splits against the model and reedsolo)
   * - Marks outside a codeword and all marks under ``ers_max`` = 0 were
       ignored, which also lost the marks that open and close bursts. A burst
       ending in a header's unused tail stayed open and marked the next
       codeword whole, and a burst across a switch from ``ers_max`` 0 to 16
       lost its erasures and raised a false marker error.
     - high
     - The burst state and the marker errors follow every accepted beat
       whatever its codeword, kind and profile. Membership and ``ers_max``
       gate only the effects.
     - ``test_erasure.py::test_stream_marks_in_header_tail``,
       ``test_stream_burst_across_blocks``, ``test_ers_max_zero``;
       ``test_top_erasure.py::test_*_marked_headers`` (a burst ending in a
       header's tail), ``test_*_ers_commits`` (bursts across switches between
       ``ers_max`` 0 and above zero in both directions, each followed by a
       marked and an unmarked codeword) and ``test_*_marks_framing``
   * - Dropped erasures kept their effects. At n = 544, t = 16, eta = 5,
       ``ers_max`` = 8 and 20 marked symbols with 18 errors, the marked
       confidences were already zero and the least-reliable list held only
       correct unmarked symbols, so a codeword that Chase rescues without
       marks was released uncorrectable.
     - medium
     - Payload confidences are stored unchanged, two least-reliable lists are
       kept and one is chosen at the codeword's end, erasure positions score
       zero only when the erasures are used, and headers keep the zeroing.
     - ``test_erasure.py::test_dropped_rescued_with_marked_lrs``,
       ``test_chase_dropped_as_without_marks``; the ``erasure_rescue`` case of
       ``test_chase_engine.py``; ``test_top_erasure.py::test_*_dropped_rescue``
       (reproduced bit for bit at the top level)
   * - The failure rules tested the degree of Λ and not the solver's length L.
       At t = 16, ρ = 30 and two errors with T_31 = 0, Λ ends as a nonzero
       constant with L = 1, every other rule passes, and a word that is not a
       codeword is released as corrected.
     - high
     - The decode fails when L differs from the degree of Λ, and roots are
       counted against L, on the hard path and in the Chase lanes. The hard
       path without erasures already had the rule on L.
     - ``test_erasure.py::test_last_forney_syndrome_zero`` (ρ = 2t − 2, two
       errors, flagged by the rule on L); the solver's unit bench
       (``test_bm_small.py``, the same case, L other than the degree of Λ at
       its output); ``test_top_erasure.py::test_*_hard_corners`` (flagged as
       the model says)
   * - Same-beat marks could overlap bursts. With a burst open, an end at lane
       15 and a start at lane 10 counted offsets twice, so Γ had double roots
       and six wrong symbols left unflagged. With none open, a start at 30
       and an end at 10 gave a run of negative length.
     - high
     - A same-beat start is taken only above an open burst's end, and an end
       only at or above a new start's index. Other marks are marker errors,
       runs are built from per-symbol mark bits, and Ψ' = 0 at any errata
       position is a failure.
     - ``test_erasure.py::test_same_beat_orders``,
       ``test_stream_same_beat_marks``; the assertion of ``crs_erasure_chk``
       and ``crs_chien_errata_chk`` that a codeword's runs are disjoint and
       inside the codeword; the ``slope_zero`` flag of ``crs_chien_errata``,
       checked on double roots and roots on erased symbols by its bench;
       ``test_top_erasure.py::test_*_marks_framing`` (both rejected orders in
       one beat at the top level); the distinct-locator assertion of
       ``crs_chien_forney_chk``

Review of the size limits
-------------------------

The size limits of a build (interface specification, section Size limits) and
the reduced build of the gate-level checks were reviewed from the interface
specification and the implementation document alone, after their RTL had been
written.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - The reduced build with ``ILV_LIMIT`` 2 (or ``N_MAX`` 255) and the
       64-row replay of ``crs_chien_forney``: a 2-way block of n = 63 spans
       41 rows, and its last solver result comes after the 56 cycles that the
       replay covers. The replay, tag, pick and Chase queue parameters are
       not tied to the limits that the register block checks.
     - high (a build that elaborates and decodes wrongly)
     - Fixed. Elaboration stops with a message that names the relation when
       the replay, tags or picks of the root search or the Chase queue or
       contexts fall short of the limits. The relations are given in the
       implementation document, section Gate-level checks.
     - ``test_elab_limits.py`` (each relation broken on the reduced build),
       ``make lint-elab`` (the three builds), ``test_top_limits.py`` and
       ``dv/gates/run_top.py --rtl`` (the reduced build as given)
   * - A reset profile with n below 11·W, above ``N_MAX`` or with an odd
       n − k elaborates, and the block resets into a profile that a
       ``COMMIT`` would refuse.
     - high (on a build given such reset values)
     - Fixed. ``crs_regs`` stops elaboration with a message that names the
       rule when its reset profile breaks any commit rule (n against 11·W and
       ``N_MAX``, n − k, t, eta, I, I·n and the bank), and ``crs_rsfec_top``
       when ``RESET_N`` or ``RESET_K`` does not fit a profile field.
     - ``test_regs_elab.py`` (each rule broken in slang and Verilator, each
       edge elaborating, the three builds), ``test_top_limits.py::test_elaboration_reset_t_limit``
   * - A header that is aborted (nine idle cycles, or a strobe inside it)
       has no row in the table of the edges at which a header stops holding
       its bank, so a later write to that bank has no specified outcome.
     - medium (unspecified)
     - Fixed. The interface specification gives A + 5, A being the edge of
       the aborting strobe's beat or of the ninth idle cycle, as for an
       overrun. ``crs_rx_front`` carries the bank of an aborting close through
       the stages of a header end, and keeps an open header's bank while the
       strobe behind it adopts another profile.
     - ``test_top.py::test_small_bank_in_use_abort`` (writes at A + 4 to
       A + 7 after a strobe and after nine idle cycles)
   * - A write to ``LIMIT_y`` with y at or above ``HDR_CONTEXTS`` on a valid
       or in-use bank: one rule says it completes without error and is not
       kept, another that such writes complete with PSLVERR.
     - medium (unspecified)
     - Fixed. Such a write follows the rules of every other descriptor word
       (PSLVERR while the bank is in use or valid), and the words read zero
       and keep nothing.
     - ``test_top_limits.py::test_reduced_limit_above_contexts`` (a free, a
       valid, a named and a searched bank), the register bench
       (``limits_above_contexts``)
   * - After ``presetn`` the bank contents are said to be kept, while the
       register map gives every register a reset value of zero.
     - low (contradiction)
     - Fixed in the specification. Bank rows and descriptor words have no
       reset value and survive ``presetn``. Unused bits of ``CODE``,
       ``SEARCH`` and ``STEPS``, which had read back as written, now read as
       zero.
     - ``test_top_header.py::test_small_bank_presetn``, the register bench
       (``presetn_keeps_every_word``)
   * - The reduced build's headers change up to 60 bits, more symbols than
       its t + ``ETA_MAX`` = 5 corrections a stored word.
     - none (the documents did not say what a stored correction holds)
     - No change to the design. A header mask shares the bits of the
       corrections of its stored word, and five 20-bit corrections hold its
       64 bits.
     - ``dv/gates/run_top.py --rtl`` and ``test_top_limits.py::test_reduced_traffic``
       (headers of the (15,9) code on the reduced build against the model)
   * - ``BUILD`` shows ``N_MAX``, ``ETA_MAX`` and ``PAR_MAX`` but none of the
       interleave and H bank limits, so software finds them only by refusals.
     - low
     - Fixed. ``LIMITS`` shows ``ILV_LIMIT``, ``HDR_CONTEXTS``, ``HDR_ROWS``
       and ``HDR_BITS``, and the C register header has its fields.
     - ``test_top_limits.py::test_reduced_registers``,
       ``test_small_build_register`` and ``test_large_build_register``
