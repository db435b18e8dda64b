Architecture
============

The receive path is a fixed-latency pipeline. Every beat is written into a
delay line and leaves exactly 1,024 cycles after it was accepted, while the
decoders work on a copy and post their results into a descriptor queue that the
output stage reads just before the codeword leaves. The transmit path is a
systematic encoder that solves the parity symbols as erasures. Both paths and the
APB4 register block run on ``clk``.

.. code-block:: text

   s_axis_rx -> crs_rx_front -+-> crs_delay_buffer ---------------> crs_rx_out -> m_axis_rx
                              |        | confidence rows              ^
                              +-> crs_syndrome -> crs_ers_queue ->    |
                              |     crs_erasure -> crs_bm ->          |
                              |     crs_key_equation ->               |
                              |        crs_chien_forney -> crs_soft_queue
                              +-> crs_lrs_select -> crs_chase --------^
                              +-> crs_hdr_dec ------------------------^
   s_axis_tx -> crs_encoder -> m_axis_tx
   apb ------> crs_regs (profiles, counters, irq)

Conventions
-----------

Signals between units are named source_destination_meaning. A registered unit
output ends in ``_q`` and a combinational one in ``_d``. Inside a unit, ``_sN``
names the value of pipeline stage N. Widths, packed structs and fixed numbers
live in ``crs_pkg``. Field arithmetic uses the constant functions of
``crs_gf_pkg``, which take m and the polynomial as arguments, so every table is
built at elaboration.

Unit latency counts register stages from input to output inclusive: a value
sampled at edge k by the first stage appears at the output after edge
k + L − 1 and is sampled by the next unit at edge k + L. The receive path has
``FRONT_LATENCY`` + ``DELAY_BUF_LATENCY`` + ``OUT_LATENCY`` = 1,024.

Receive front end
-----------------

``crs_rx_front`` registers the input, applies the framing rules of the interface
specification, adopts profiles and computes confidences. Its outputs leave
exactly ``FRONT_LATENCY`` = 4 stages after the input beat was accepted, one row
per cycle whether a beat was accepted or not.

``front_rx_marks_q`` (``crs_marks_t``) describes the row:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``row``
     - row number, a free-running count of cycles modulo 1,024, also the
       delay-buffer address of the row
   * - ``valid``
     - the row holds an accepted beat
   * - ``sop``, ``sop_idx``, ``sop_kind``, ``sop_prof``
     - a codeword or interleaved block opens at ``sop_idx`` under ``sop_prof``
   * - ``rej``
     - a rejected strobe, described by ``sop_idx``, ``sop_kind`` and
       ``sop_prof.tag`` while ``sop`` is low
   * - ``eop``, ``eop_idx``, ``eop_kind``, ``eop_prof``
     - a codeword or block ends normally at ``eop_idx``, and ``eop_prof`` is
       the profile it adopted at its start
   * - ``eop_overrun``
     - the ending header is an overrun and gets no queue entry
   * - ``eop_entry``, ``eop_start_row``
     - first queue entry allocated to the ending codeword or block (when not
       an overrun) and the row of its start
   * - ``abort``, ``abort_kind``, ``abort_tag``
     - the codeword open before this row's start was aborted
   * - ``mark_err``
     - a burst mark of the row's beat was ignored by the order rules

A block of depth I spans I·n line symbols, and the framing counters, the
idle-cycle limit and the strobe rules treat it as one codeword. Queue entries
are allocated by the front end in order from an 8-bit counter that ``rst_n``
clears. A block that ends normally takes I consecutive entries (modulo 256),
codeword c using ``eop_entry`` + c, and a header that is not an overrun takes
one. A header is one codeword under any depth, so the front end clears
``ilv`` in the profile of every header mark, and later units take I from the
profile alone. ``front_rx_hard_q`` holds the hard symbols, ``front_rx_conf_q`` the
2-bit symbol confidences, ``front_rx_bitconf_q`` the 2-bit bit confidences and
``front_rx_second_q`` the second-best symbols (the hard symbol with its
least-confident bit inverted, the lowest bit index on a tie).

The burst marks of the input beat are taken by ``crs_rx_marks``, which reads
the input register and gives the beat's mark bits and marker error in stage 2,
beside the framing state. The burst state is kept on every accepted beat,
whatever the codeword, its kind or its profile. ``rst_n`` closes an open burst
and ``presetn`` does not reach it. Stage 2 also knows which lanes belong to the
codeword open before the beat and which to the one that the beat starts, so
each side of a split beat is judged by its own profile. A mark bit acts only on
a symbol of a codeword whose profile has ``ers_max`` above zero. On a payload
symbol it becomes an erasure bit, and on a header symbol it sets the
confidence of every bit of the symbol to 0 in ``front_rx_bitconf_q`` (and in no
other output). Symbols of an aborted codeword keep their erasure bits, and
symbols outside every codeword have none. ``crs_rx_runs`` reads the front end's
own output rows and erasure bits and gives the runs of every payload block
that ends normally.

.. list-table:: Erasure outputs of ``crs_rx_front``
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``front_rx_ers_q``
     - W bits
     - erasure bit of each symbol of the row, lane j in bit j, aligned with
       ``front_rx_hard_q``
   * - ``front_ers_valid_q``
     - 1
     - a block's runs, 7 cycles after the row that ends it
   * - ``front_ers_ilv_q``
     - ``ILV_W``
     - interleave depth of the block
   * - ``front_ers_cw_q``
     - ``crs_ers_count_t`` × 4
     - queue entry, run count, ρ and runs of codeword c in element c

Profile handoff
---------------

``crs_regs`` drives ``regs_front_prof_q`` and ``regs_enc_prof_q`` with the last
profile committed to each direction (the reset profile after ``presetn``), and
pulses ``regs_front_commit_q`` or ``regs_enc_commit_q`` for one cycle in the
cycle after the commit's APB access, and once in the first cycle after
``presetn`` is released. Each datapath keeps its own pending register, loaded by
the pulse, and its own current profile, adopted from the pending register at a
codeword start or while no codeword is open. After ``rst_n`` a datapath loads
its current profile from ``regs_*_prof_q`` and clears its pending register
before its tready rises. Datapaths report ``*_regs_cur_tag_q`` and
``*_regs_pend_q``. Both committed profiles carry ``ers_max``, which only the
receive side uses.

The counters and ``IRQ_STATUS`` take their events from ``out_regs_evt_q``, the
status of the beat that ``crs_rx_out`` releases, while ``out_regs_evt_valid_q``
is high. The end beat of a payload block adds one to ``CNT_ERS`` for each of
its I codewords whose ``eop_ers`` entry has ``ers_used``, and one to
``CNT_ERS_DROP`` for each with ``ers_drop``. Any released beat with
``mark_err`` sets the marker bit.
The increments of a beat are registered before the 32-bit add. Reads and
clears take the pending increment into account, so the counters keep the
timing of the interface specification.

Flops whose outputs cross between the ``rst_n`` and ``presetn`` domains are
reset by ``rst_edge_n``, a copy of the domain's reset that asserts and releases
on a clock edge, so the other domain never sees them change between edges.
``crs_reset_sync`` produces both copies of each reset.

Hard decode
-----------

``crs_syndrome`` takes the rows with payload marks and produces the 32 syndromes
S_i = r(alpha^(FCR+i)) of every payload codeword that ends normally, with the
context given at its end. A block of depth I gives I syndrome sets, one per
codeword, in slot order with the slot on ``out_slot_q``. The lanes of each beat
are first arranged by phase (lane l goes to position (l mod I)·W/I + l div I),
so the lanes of one codeword take W/I consecutive positions in their own order
and its sums step by alpha^((FCR+i)·W/I) a beat. The codeword in slot c sits on
phase (c + r) mod I, where r is the block's start index mod I. A split beat has
a second set of position products for the opening block, because the closing
and opening blocks can arrange their lanes differently. The closing sets wait
in a queue of eight and leave at most one every ``OUT_GAP`` cycles (11 on the
receive side, 1 in the encoder), the first ``SYN_LATENCY`` = 6 stages after
the block's end row. An abort discards the open block. The encoder uses the
same module.

``crs_ers_queue`` pairs every syndrome set with the erasure runs of its
codeword. The runs of a block leave ``crs_rx_runs`` together, 7 cycles after its
end row, and are queued in codeword order. Each syndrome set is held for
``SYN_DELAY`` = 2 cycles, which brings even the first set of a block behind its
runs, and then leaves with the runs at the head of the queue. A set leaves at
most ``SYN_LATENCY`` + 11·(I − 1) cycles after its end row, and a block of I
codewords spans at least 11·I rows, so at most seven codewords wait for their
sets and the queue has eight entries (two when ``ILV_LIMIT`` is 1). The use rule
of the interface specification is applied as the set leaves. A codeword that
does not use its erasures continues with ρ = 0 and no runs, so every later unit
decodes it errors-only, and the outcome travels in the context
(``crs_ers_ctx_t``) to the descriptor. The unit's latency is 3 cycles.

``crs_erasure`` takes the syndromes with ρ and up to four runs of erased
offsets, and gives the erasure locator Γ(x) and the Forney syndromes
T(x) = Γ(x)·S(x) mod x^2t. A pipelined exponentiator gives the first locator
α^(n−1−j) of each run and a constant multiplication by α^−1 the next ones, and
every step multiplies both Γ and T by (1 + X·x). The 33 steps are folded into
three stages of 11, so the unit takes a codeword every 11 cycles at any ρ up to
32, with a fixed latency of 36 cycles, and a codeword whose erasures are not
used leaves with Γ = 1 and T = S. The top sizes it for 2·``T_LIMIT`` + 1 steps
in stages of at most 11.

``crs_bm`` is an inversionless Berlekamp-Massey solver folded into ``STAGES``
stages of ``ITER_PER_STAGE`` iterations, which accepts one codeword every
``ITER_PER_STAGE`` cycles. It takes T with ρ (``in_rho``), runs 2t − ρ
iterations on T_ρ to T_{2t−1}, and returns the error locator Lambda (scaled by
a nonzero constant) and the register length L, at a fixed latency of at most
``BM_LATENCY_MAX`` (42 cycles at t = 16). An unused iteration only shifts the
array, so Lambda leaves at the same cells for every ρ. With ρ = 0 it runs the
2t iterations on S of errors-only decoding. L is returned as the solver found
it, so a length that differs from the degree of Lambda reaches the root search.
The unit also multiplies out Omega = S·Lambda mod x^(2t) from the low terms of
its input, which the Chase lanes use. The hard path carries Γ and T through the
solver's context instead.

``crs_key_equation`` multiplies out the evaluator Ω(x) = Λ(x)·T(x) mod x^2t from
the full T, because a solver loaded with T_ρ to T_2t−1 alone cannot give the
low-order terms that the erasure values need. Its 408 products at t = 16 are
folded over 11 cycles on 38 multipliers, with a fixed latency of
``KEY_EQ_LATENCY`` = 12 cycles. Its outputs go to the root search as
``keq_chien_*``: Λ, L, Ω and Γ, each zero above 2·``T_LIMIT`` terms, and the
context.

``crs_chien_forney`` delays the front-end marks by ``HARD_LATENCY`` = 216
cycles and replays each payload block's rows. It takes the results of
``crs_key_equation`` (Λ, L, Ω, Γ and the erasure context). The I locators of a
block are gathered before its start row is replayed, and the one that belongs
to a replayed start has a ``start_row`` equal to the row, so aborted blocks,
which have none, are skipped. Two banks of W evaluators take the closing and the
opening block of a row, each with its lanes arranged by phase as in
``crs_syndrome``, and each quarter of a bank is fed the locator of one phase.
Up to 2I locators are therefore live in a split row, and every locator steps by
alpha^(k·W/I) a row. The location of the symbol at offset j of a codeword is
alpha^(n-1-j).

The roots of a row are compacted into a root queue and land in slots kept by
codeword tag, in offset order. Tags are given in codeword order, so the oldest
open codeword sends its roots to ``crs_chien_errata`` as they land, three a
cycle while the errata unit's root queue has room, and closes with an end
strobe after its end row. ``crs_chien_errata`` takes Ω, Γ, Λ and the erasures
of each codeword straight from the key-equation stage and returns the value at
every erasure and error root. A codeword fails when L differs from the degree
of Λ, when 2·deg Λ + ρ exceeds 2t, when the number of roots at offsets 0 to n−1
differs from deg Λ, or when ``crs_chien_errata`` raises one of its flags. The
first two rules are decided when the locator arrives, and such a codeword is
given no roots. The result is written to the codeword's queue entry as a
``crs_desc_t`` with the erasure flags of the codeword and its nonzero values as
corrections, erasures first, each as an offset in the codeword's own symbols.
A zero value at an erasure is left out, so ``ncorr`` counts the changed
symbols. Writes leave one per codeword in codeword order, never in consecutive
cycles.

.. list-table:: Queue write after the block's end row, ``HARD_LATENCY`` = 216 (``make test``, ``test_chien_forney_*.py``)
   :header-rows: 1

   * - Traffic
     - Large build
     - Small build
   * - single codewords, any error pattern
     - 265 to 269 cycles
     - 259 to 266 cycles
   * - 4-way blocks of 2t errata positions a codeword
     - 289 cycles
     - 289 cycles
   * - blocks of changing depth back to back, t errors a codeword
     - 300 cycles
     - 283 cycles

The bench accepts writes up to 300 cycles after the end row.

The unit parameter ``T_LIMIT`` (default ``T_MAX`` = 16) bounds the locator
terms that the unit stores and evaluates, the Ω and Γ terms that the errata
unit takes (2·``T_LIMIT``) and the corrections that it keeps per codeword. A
build with a smaller value fails every locator of a higher degree and every
codeword whose ρ + deg Λ exceeds 2·``T_LIMIT``. The top passes its own
``T_LIMIT``. Three more unit parameters, each with the shipped value as its
default, size the unit for its layout and for the reduced build of the
gate-level checks (Implementation, section Gate-level checks):
``REPLAY_LATENCY`` (default ``HARD_LATENCY``, ``CHIEN_REPLAY`` of the top) sets
how far the replay runs behind the marks, ``TAGS`` (default 16, ``CHIEN_TAGS``)
the codewords in flight between their start and their last root, and ``PICKS``
(default 2, ``CHIEN_PICKS``) the roots that leave the root queue a cycle. The
errata unit holds the codewords between their key-equation result and their
first errata position, 32 at the default ``REPLAY_LATENCY`` and 16 at 64. The
unit stops elaboration when ``PICKS`` roots a cycle cannot take ``T_LIMIT``
roots every 11 cycles, and the top when the replay or the tags cannot serve its
limits (Implementation, section Gate-level checks).

``HARD_LATENCY`` covers the slowest block, a 4-way block of 65 beats and 8 idle
cycles, from its start row to the start values of its last codeword.

.. list-table:: Hard-path latency of the slowest block
   :header-rows: 1

   * - Step
     - Cycles
   * - start row to end row
     - 72
   * - end row to the fourth syndrome set
     - 39
   * - erasure queue
     - 3
   * - erasure unit
     - 36
   * - solver
     - 42
   * - evaluator
     - 12
   * - start values of the root search
     - 8
   * - total, against ``HARD_LATENCY`` = 216
     - 212

The top stops elaboration when ``CHIEN_REPLAY`` is below this total for its own
limits. The reduced build of the gate-level checks needs 78 rows (24 rows of a
codeword of 63 symbols, 6 to its syndromes, 3, 12 in an erasure unit of nine
steps, 13 in a one-stage solver, 12 and 8) and replays 80.

Delay buffer, soft queue and output
-----------------------------------

``crs_delay_buffer`` stores every row, valid or not: the hard symbols with a
32-bit sideband slot holding ``crs_row_side_t``, and in a second array the
symbol confidences with the same sideband for the Chase engine. Each array
holds two rows a word and alternates write and read cycles, so each RAM macro
sees one access a cycle. It returns each row exactly ``DELAY_BUF_LATENCY``
stages after it was written, with its row number, and presents no valid row
until rows written after ``rst_n`` arrive.

``crs_soft_queue`` holds one descriptor per allocated entry in a one-port RAM of
256 words, with per-entry state in flops: live, start row, kind, interleave
depth, soft pending, merged. Entries are allocated from the front-end marks at
the end of a codeword or block. A block of depth I takes I consecutive entries
from the end mark's entry, codeword 0 first, each with the block's start row
and depth, and a header takes one entry whatever the depth of its profile.
Entries are written by the hard path and may be claimed and merged by a soft
engine, one entry at a time. The output stage probes the next two entries
(live bit, start row and depth) and fetches them in order. The probe is
answered from a window of flops that holds the state of the entry probed in
the previous cycle and of the two entries above it. The window moves with the
probe and takes in each cycle's allocation and fetch, and only the entry that
enters it is read from the state arrays. The probe entry must therefore start
at 0 after ``rst_n`` and stay or move up by one from one cycle to the next, as
the output stage's does. A fetch has priority on the RAM, returns the
descriptor ``FETCH_LATENCY`` stages later, frees the entry and locks it against
merges. A merge that meets a fetched entry, in the same cycle or later, is
dropped, and a fetch of an entry whose soft work was claimed and never merged
reports a timeout.

The parameter ``CORR_LIMIT`` of ``crs_soft_queue`` (default ``CORR_MAX``, 37)
clears the corrections above it in every word the queue stores or returns. A
header mask shares those bits and is cut with them. The top passes
``CORR_MAX`` when ``T_LIMIT`` is 16. Below that it passes 2·``T_LIMIT`` +
``ETA_MAX``, the most that a Chase decode with erasures changes, or the
corrections that a mask of ``HDR_BITS`` bits fills when they are more, so no
word of such a build is cut. Only the layout of the unit alone cuts
corrections and masks.

The RAM stores the descriptor fields above the corrections, the first
``CORR_LIMIT`` corrections and, when these do not reach it, the 9-bit count of
a header, so its width and its number of ``fakeram7_256x256`` columns follow
``CORR_LIMIT``.

.. list-table:: Descriptor RAM width
   :header-rows: 1

   * - ``CORR_LIMIT``
     - Word
     - Macro columns
   * - 37 (large and small builds)
     - 798 bits
     - 4
   * - 9 (reduced build, t = 4)
     - 247 bits
     - 1
   * - 4 (layout of the unit alone)
     - 147 bits
     - 1

``crs_rx_out`` reads rows ``OUT_LATENCY`` = 8 stages before they leave. Rows
arrive one a cycle, so the distance between the row in hand and an entry's
start row tells how many cycles remain before that start row arrives. The I
entries of a block are fetched in consecutive cycles, the first I − 1 rows
ahead of the start row and the last one at it, so every descriptor is in hand
when the start row reaches stage 4, the stage where descriptors meet their
rows. An entry whose successor opens a block that is due in the next cycle is
fetched one cycle early, which can move a header's fetch up to three rows ahead
of its start row. A single codeword is therefore fetched at its start row, and
a block's entries are locked up to I − 1 cycles earlier. Descriptors that
arrive before their start row wait in one of two sets, taken by blocks in turn.
A start row without a fetched entry opens a block without a decode.

The output stage tracks the open block's tag, kind, depth, start index and
symbol offset. Offset j of codeword c is line symbol I·j + c of the block, so
lane l of a beat belongs to codeword (l − r) mod I, where r is the start index
mod I. All lanes with the same l mod 4 therefore belong to one codeword of the
closing block and one of the opening block. The corrections are sorted into
these four lane classes in stage 4, and each lane compares the corrections of
two codewords only, as it does for single codewords. The end row carries
codeword 0's status in the base fields and the others in ``eop_slot``. An
abort reports the open block's kind, tag and depth.

The erasure flags of codeword c of an ending payload block are copied to
``eop_ers`` entry c from its descriptor, whatever its status, so that a
codeword released with ``uncorr``, ``rescued`` or ``timeout`` keeps them.
Headers, overruns and entries at or above I report none. ``mark_err`` of each
beat is taken from the row's sideband, where the delay buffer carried it from
the front end.

The parameter ``CORR_LIMIT`` of ``crs_rx_out`` sets how many corrections of a
descriptor are applied, and its default is ``CORR_MAX`` (37), every correction
a descriptor can hold. The top passes the value of ``crs_soft_queue``. A
codeword with more corrections, which only the layout of the unit alone can
receive, is patched at its first ``CORR_LIMIT`` corrections and still reports
its full count. The corrections do not change the fetch schedule. Every lane
compares its lane index with 2·``CORR_LIMIT`` corrections in stage 5 (74 at
37) and XORs the hits, and the offsets of every correction are placed in stage
4 in parallel, so a row takes all corrections of the 2·I codewords that it can
hold in one cycle.

Soft decoders
-------------

``crs_lrs_select`` streams every payload codeword and delivers its ETA_MAX
least-reliable symbols six cycles after the end row. It keeps one list per
codeword slot for the block that closes in a row and for the one that opens,
``SLOTS`` slots each (default ``ILV_MAX``, 4). Each list is kept twice, once
over every symbol (``lrs_chase_list_q``) and once over the symbols whose mark
bit in ``front_lrs_ers_q`` is clear (``lrs_chase_clean_q``), and both leave
with the same strobe and entry. The list over every symbol is the least
reliable of the unmarked and the marked list of the specification, so the
marked list is not kept on its own. The two selections share the row decode
and the lane masks and double the rank, pick and list stages. An unmarked
list that finds fewer than ETA_MAX symbols ends in zero entries. The top sets ``SLOTS`` from
``ILV_LIMIT``, and a build with fewer slots supports interleave depths up to
``SLOTS`` only.

``crs_chase`` keeps the Forney syndromes, erasure locators and lists of
payload codewords until their hard results arrive, claims the queue entry of
every eligible failure, and runs the test patterns of up to four codewords
through eight solver lanes. A codeword that uses its erasures keeps them in its
Chase decode and flips only unmarked symbols, and any other codeword is decoded
as one without marks. It
reads the codeword's confidence rows through the delay buffer's read port: a
request is accepted in the cycles where ``delay_chase_rd_ready_q`` is high (the
cycles whose input row is even, when the confidence array is not written), and
both rows of the word return exactly two cycles later. The engine is described
in the Chase engine document.

``crs_hdr_dec`` decodes one header codeword at a time from the H bank that its
profile names, with 16 Fano contexts that read H columns from flop arrays in
``crs_regs``. It claims the header's entry at the end row and merges a bit mask
before its deadline. It is described in the header decoder document.

Transmit encoder
----------------

``crs_encoder`` cuts the message stream into k-symbol messages, frames each as
an n-symbol codeword with zero parity slots, computes its syndromes with a
``crs_syndrome`` instance, solves the 2t parity symbols at positions 0 to 2t−1
as erasures with per-t constants computed at elaboration, and inserts them into
the framed beats after a fixed delay.

Interleaved blocks
------------------

A profile with interleave depth I of 2 or 4 sends I codewords side by side, so
line symbol q of a block belongs to codeword q mod I. Every receive unit
latches the block's depth and r = start index mod I at the start mark, and lane
l of every beat of the block then belongs to codeword (l − r) mod I. W is a
multiple of 4, so this holds for every beat of a block, and the lanes of one
codeword keep their order within a beat. The units that need whole codewords
(``crs_syndrome``, ``crs_chien_forney``) first arrange each beat's lanes by
phase, so that the W/I lanes of one codeword sit side by side, and their
per-beat steps become powers of alpha^(W/I). The closing and the opening block
of a split beat each keep their own arrangement.

The front end frames a block like one codeword of I·n symbols and allocates
its I queue entries at the end, codeword 0 first. From there each codeword is
handled on its own: one syndrome set, solver pass, Chien and Forney result,
least-reliable list, Chase context and descriptor per codeword, all in
codeword order and with offsets in the codeword's own symbols. The I syndrome
sets of a block wait in a queue and enter the solver one every 11 cycles, which
is why ``HARD_LATENCY`` is set by the slowest block (a 4-way block of 65 beats
and 8 idle cycles). The Chase engine copies the confidences of every claimed
codeword of a block into its context's store in one read of the block's rows,
so a lane pass reads W confidences of one codeword a cycle at any I. The output
stage fetches the I descriptors of a block in consecutive cycles before its
start row, places offset j of codeword c at line symbol I·j + c, and reports
all I statuses on the beat that holds the block's last symbol.

The encoder frames a message block of I·k symbols, computes its I syndrome
sets with the same interleaved ``crs_syndrome``, and inserts the parity of all
I codewords into the block's last 2t·I line symbols. Headers are never
interleaved, and the front end gives every header mark I = 1.

Erasure units
-------------

Errors-and-erasures decoding (interface specification, section
Errors-and-erasures decoding) adds units to the front end and the hard path.
Each is tested on its own bench. ``crs_rx_marks`` and ``crs_rx_runs`` are
instantiated in ``crs_rx_front`` (see Receive front end).

``crs_rx_marks`` reads the front end's input register. It keeps
the burst state on every accepted beat and turns the beat's start and end
marks into one mark bit per symbol, one cycle later, with a marker-error flag
for each mark that the order rules ignore. Each lane compares its index with
the start and the end index in parallel, so no lane waits on another.

``crs_erasure`` and ``crs_key_equation`` sit on the hard path between the
erasure queue and the root search (section Hard decode).

``crs_rx_runs`` gives ``crs_erasure`` the runs that it takes with each
codeword's syndromes, and reads the output rows of ``crs_rx_front``. Every
accepted beat brings one erasure bit per symbol with the beat's framing marks.
The lanes are placed as in ``crs_syndrome``, so that the symbols of one codeword
fill a segment of W/I positions in the codeword's own order, once under the
depth of the block that closes in the beat and once under that of the block that
opens. A span of positions is summarized by its marked count, its run count and
its first ``ERS_RUNS`` runs. Two adjacent summaries are joined by adding their
counts, and when the first ends on a marked symbol and the second starts on one,
its last run is extended by the second's first run. The beat is cut into eight
parts of W/8 positions, or four parts of W/4 when W is not a multiple of 8 (W =
4 in the reduced build). A part of even width is joined from two leaves, each
summarized symbol by symbol. Eight parts are joined pairwise to quarters, and
four parts already are quarters. The next two stages join the quarters to halves
when I is 1 or 2, and the halves to the whole beat when I is 1. The next stage
selects each codeword's segment and turns its run starts into offsets in the
codeword, and the last joins it to the codeword's tally, which an idle cycle
leaves as it is. A block start replaces the tallies of the block before it, so
both blocks of a split beat are counted.

ρ, every run length and the run count saturate one above what any codeword can
use (33 marked symbols and five runs), so that the use rule can be applied
later against the profile's ``ers_max``. When a block ends, the results of its
I codewords leave together in codeword order, each with its queue entry, which
is the entry of the matching syndrome set. Blocks that are aborted, headers and
rejected strobes give no result.

.. list-table:: ``crs_rx_runs`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``in_marks``
     - in
     - ``crs_marks_t``
     - framing marks of the beat from ``crs_rx_front``
   * - ``in_ers``
     - in
     - W bits
     - erasure bit of each symbol of the beat, lane 0 in bit 0
   * - ``out_valid_q``
     - out
     - 1
     - a block's results, 7 cycles after the beat that ends it
   * - ``out_ilv_q``
     - out
     - ``ILV_W``
     - interleave depth of the block
   * - ``out_cw_q``
     - out
     - ``crs_ers_count_t`` × 4
     - codeword c in element c, entry, run count, ρ and runs, zero at c ≥ I

The results leave one cycle after the syndrome set of codeword 0 leaves
``crs_syndrome`` at its shortest, so the path that pairs them will delay the
syndromes by at least one cycle.

``crs_chien_errata`` sits in ``crs_chien_forney`` after the root search and
gives the value at every errata position of a codeword, its error roots and its
erasures. A codeword's Ω, Λ, Γ, runs, n and t are loaded once, and its error
roots follow as the root search finds them, up to ``ROOTS`` a cycle, in codeword
order and closed by an end strobe. The unit issues the erasures of the oldest
codeword from its runs first and its roots after them, up to three positions a
cycle and at most 2t a codeword, so the 32 positions of a codeword at t = 16
take 11 cycles. Each position goes down one of three identical pipelines. The
exponentiator of ``crs_erasure`` gives X^−1 = α^(j+1−n) from the offset j, six
Horner chains over y = X^−2 evaluate the even and odd halves of Ω, Γ and Λ with
one multiply and add a stage (16 stages at t = 16), a combining stage forms
Ω(X^−1) and the two factors of Ψ', ``crs_gf_inv`` inverts Ψ', and a last
product gives the value. With FCR other than 1 a square-and-multiply chain
beside the Horner stages gives the factor X^(1−FCR). Each Horner stage keeps
the coefficients of the codeword whose positions it holds and takes them from
the stage before when a codeword's first position arrives, so the pipeline
carries no codeword tags and a codeword may be issued over any number of
cycles while its roots arrive.

.. list-table:: ``crs_chien_errata`` at t = 16 and GF(2^10)
   :header-rows: 1

   * - Item
     - Value
   * - positions a cycle, roots taken a cycle (``POINTS``, ``ROOTS``)
     - 3, 2
   * - issue register to results (``Latency``)
     - 34 cycles (31 on GF(2^8))
   * - last input of a codeword to its result, unit idle
     - 36 cycles (``make test``, ``test_chien_errata.py``)
   * - multipliers
     - 88 a pipeline (76 in the Horner chains, 8 in the inverter), 264 in all
   * - coefficients kept by the Horner stages
     - 753 symbols
   * - codewords between input and the first Horner stage (``SLOTS``)
     - 4
   * - roots waiting for their codeword (``ROOT_DEPTH``)
     - 32

Results leave in codeword order, up to three positions a cycle with their
offset, an erasure bit and the value, and a codeword's flags leave with its
last positions. A codeword never finishes its issue in the cycle after another,
so the flags of two codewords are at least two cycles apart. The unit has no
hold on its root input, and reports the roots that it takes from its root queue
each cycle (``out_root_taken_q``) so that the sender can keep count of the room. A position whose Ψ' is zero is given the value zero. A zero
value at an erasure is normal and raises no flag.

.. list-table:: Failure flags of ``crs_chien_errata``
   :header-rows: 1

   * - Flag
     - Set when
   * - ``slope_zero``
     - Ψ' is zero at an error root or at an erasure
   * - ``root_zero``
     - the value at an error root is zero
   * - ``root_erased``
     - an error root lies on an erased symbol
   * - ``excess``
     - the codeword has more than 2t errata positions, the roots past 2t being
       dropped

The other rules of the specification (L against the degree of Λ, the degree
bound and the root count) stay with the root search, which counts the roots.
With interleaving the root search finds the roots of a block's codewords mixed
in row order, so ``crs_chien_roots`` regroups them by codeword tag ahead of this
unit. Within ``crs_chien_forney`` no codeword has more than 2t positions, so
``excess`` is never raised there.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Array
     - Organisation
     - Wrapper
   * - hard symbols and sideband
     - 512 words of two rows of W·m + 32 bits
     - ``crs_ram_sp``
   * - symbol confidences and sideband
     - 512 words of two rows of 2·W + 32 bits
     - ``crs_ram_sp``
   * - soft-queue descriptors
     - 256 words of 798 bits at ``CORR_LIMIT`` 37
     - ``crs_ram_sp``
   * - encoder delay line
     - 256 words of two beats (32 used)
     - ``crs_ram_sp``
   * - Chase waiting queues
     - 16 words of 377 bits and 16 of 168 bits
     - ``crs_ram_tp``

``crs_ram_sp`` is a one-port RAM with a one-cycle registered read and no write
mask. Its behavioural model serves simulation. With ``CRS_ASAP7_MACROS``
defined it tiles ``fakeram7_256x256`` macros. ``crs_ram_tp`` has one write and
one registered read port and a behavioural model only.
