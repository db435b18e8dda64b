Chase engine
============

A payload codeword whose hard decode fails is decoded again from its soft
information when its profile has soft enable set and eta above zero. Two units
do this. ``crs_lrs_select`` watches the front-end rows and keeps the
``ETA_MAX`` least-reliable symbols of every payload codeword.
``crs_chase`` waits for the hard result of each codeword, and for a failure it
tries the 2^eta − 1 test patterns on eight solver lanes, picks the winner,
computes its error and erasure values, checks the corrected word against the
syndromes and merges the result into the codeword's soft-queue entry. The
result is the one defined in the interface specification under soft decoding
of payload codewords and Chase decoding with erasures.

The engine works from the output of ``crs_erasure``, the Forney syndromes
T = Γ·S mod x^2t and the erasure locator Γ of every payload codeword. A
codeword that does not use its erasures arrives with Γ = 1 and T = S, so it is
decoded exactly as a codeword without marks.

.. code-block:: text

   crs_rx_front -> crs_lrs_select ---------------------------+
   crs_syndrome -> crs_erasure ------------------------------+-> crs_chase -> crs_soft_queue
   crs_chien_forney (hard results) --------------------------+      ^
   crs_delay_buffer (confidence rows, read port) <-----------------+

Least-reliable symbols
----------------------

``crs_lrs_select`` follows the payload framing of the rows in the same way as
``crs_syndrome``: a codeword opens at a payload start, takes the symbols of
valid rows, and ends at its end mark or is dropped by an abort. Idle rows do
not advance the offsets, and a split row gives its lanes up to ``eop_idx`` to
the closing codeword and those from ``sop_idx`` on to the new one.

Because the symbols arrive in offset order, the list can be kept per
confidence level. For each of the four levels the unit keeps the first
``ETA_MAX`` symbols of that level. Each row contributes, per level, the first
lanes of that level in the closing and in the opening part of the row, which a
three-stage rank network finds without any dependence on earlier rows. Only
the append to the running lists is a loop, and it is a small mux indexed by
the level's count. At the end row the four lists are concatenated, lowest
level first, and the first ``ETA_MAX`` entries form the result. The order is
therefore the lowest confidence first and the lower offset first among equal
confidences.

Two lists leave with the same strobe. ``lrs_chase_list_q`` takes marked and
unmarked symbols alike, and ``lrs_chase_clean_q`` takes the unmarked ones
only. The engine chooses between them when it starts a context, because only
then is the use rule's outcome known.

One result leaves per payload codeword that ends normally, in order, exactly
6 register stages after its end row (``lrs_chase_valid_q`` is high in the
sixth cycle after the cycle in which the end row is at the input). Aborted
codewords and header codewords produce nothing.

Interleaved blocks
~~~~~~~~~~~~~~~~~~

A block of I codewords is framed like one codeword, and the unit keeps one set
of level lists for each of its codewords. At the block's start row it latches
I and the phase r = ``sop_idx`` mod I, and lane l of every row of the block
belongs to codeword (l − r) mod I. The lanes of one codeword keep their order
in a row, so lane l gives symbol b_c + ⌊l/I⌋ of codeword c, where b_c
starts at −⌊s/I⌋, one less when r + c ≥ I, and grows by W/I every valid row.
Offsets are therefore counted in the codeword's own symbols, and ties go to the
earlier symbol of the codeword as for I = 1. A split row ranks the lanes of up
to 2I codewords, I closing and I opening, each under its own block's I and r.

At the end row the I lists leave on consecutive cycles, codeword 0 first in
the sixth cycle as above, with entry ``eop_entry`` + c. Blocks end at least
11·I cycles apart, so the lists of one block are out before the next block's.

.. list-table:: ``crs_lrs_select`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and asynchronous active-low reset
   * - ``front_lrs_marks_q``
     - in
     - ``crs_marks_t``
     - row marks from the front end
   * - ``front_lrs_hard_q``, ``front_lrs_second_q``
     - in
     - W·m
     - hard and second-best symbols
   * - ``front_lrs_conf_q``
     - in
     - 2·W
     - symbol confidences
   * - ``lrs_chase_valid_q``
     - out
     - 1
     - a list is valid
   * - ``lrs_chase_list_q``
     - out
     - ``crs_lrs_t [ETA_MAX-1:0]``
     - entry 0 is the least reliable symbol
   * - ``lrs_chase_clean_q``
     - out
     - ``crs_lrs_t [ETA_MAX-1:0]``
     - as ``lrs_chase_list_q``, unmarked symbols only
   * - ``lrs_chase_entry_q``
     - out
     - 8
     - queue entry of the codeword (``eop_entry`` + c for codeword c of a block)

Engine operation
----------------

Waiting for the hard result
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The Forney syndromes, the erasure locator and the erasure context of every
payload codeword (as ``crs_erasure`` gives them, one set every 11 cycles) and
its two least-reliable lists (6 + c cycles after its block's end row) are
written into two 32-entry queues held in ``crs_ram_tp``. Every hard result pops
both queues, since the hard path writes one result per payload codeword in
codeword order. A codeword whose context has ``flags.used`` set takes the
unmarked list, so an erased symbol is never flipped, and any other codeword
takes the list of both kinds. Codewords take at least 11 cycles each on the line
and their hard results come within about 220 cycles of their block's end, so
at most about 24 entries wait at a time.

A hard result with ``fail`` set whose profile has ``soft_en`` set and eta above
zero is eligible. Its entry is claimed one cycle after the pops, whether or not
the engine takes it, so a codeword that the engine cannot take is released with
a timeout. The engine takes it when fewer than four contexts are busy, and
otherwise drops it. Contexts are used in the order of their hard results, and
each context passes through the same stages in the same order, so six
counters (started, block closed, copied, contributions done, search done,
merged) describe all of them.

Scaled syndromes and flip contributions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Inside the engine a symbol is addressed by its offset q in the codeword, which
is also its place in the context's confidence store (word ⌊q/W⌋, lane q mod
W), whatever the interleave depth. The contributions start as soon as a context
is allocated, and with beta = alpha^−(n−1) every Forney syndrome and every
term of the erasure locator is scaled:

   T'_i = T_i · beta^(FCR+i),   Gamma'_i = Gamma_i · beta^i

A change d at position q adds c'_i = d·z^−(FCR+i) to the scaled syndrome
S'_i, where z = alpha^q, and T' = Gamma'·S' mod x^2t. The locator found from
T'_rho to T'_2t−1 is Lambda'(x) = c·Lambda(beta x), and Gamma'(x) =
Gamma(beta x) vanishes at z = alpha^q for every erased offset q. The error
roots are the positions with Lambda'(z) = 0, so the Chien search starts from the solver's coefficients as they are and steps every row
by the constant alpha^(k·W) on term k at every word, without any per-codeword
multiplication. The error value at a root is z^FCR·Omega'(z) / Psi'_odd(z)
with Psi' = Gamma'·Lambda', which equals the hard path's value at X = alpha^(n−1−q).

A flip enters the Forney syndromes through Gamma', as c_T' = Gamma'·c' mod
x^2t, and this product is taken once per codeword, so a test pattern is still
an XOR. Because c'_i = a·w^i with a = d·z^−FCR and w = z^−1, term i of the
product is a·Q_i with Q_i = w·Q_(i−1) + Gamma'_i and Q_(−1) = 0. Every column
i therefore costs one multiply-add in the loop of each flip and one product by
a after it. The unit runs three chains (T', Gamma' and the beta powers that
feed both) and the recurrences of the ``ETA_MAX`` flips over 33 columns, one
column a cycle, in three register stages, and a context's contributions are
complete 38 cycles after it starts. The test syndromes of pattern p are T' xor
the contributions of the bits of p.

Confidence store
~~~~~~~~~~~~~~~~

Each context has a store of ⌈``N_MAX``/W⌉ words of W confidences (22 words
on the large build, 16 on the small one) in flops. The store of a codeword is
filled in one read of its block's rows from the delay buffer, from the start
row to the end row with idle rows skipped, and that read serves every context
that holds a codeword of the same block. The contexts of a block are filled
once the hard result of the block's last codeword has arrived (codeword I − 1,
whether it failed or not), so codewords that fail together are copied
together. Blocks are filled in context order, one at a time.

The copy is a three-stage pipeline per context. The first stage packs the
lanes of the context's codeword to the front of the row (lane I·k + ((r + c)
mod I) to place k) and advances the codeword's next offset by W/I. The second
rotates the packed row to the lane of that offset, and the third writes the
word of the offset and, for the rotated lanes that wrapped, the next one.
Lanes outside the block carry no write enable, so the partial first and last
rows need no special case. A context becomes ready for the lanes in the cycle
after the last write of its block.

Solver lanes
~~~~~~~~~~~~

Eight ``crs_bm`` instances (``STAGES`` = 2, ``ITER_PER_STAGE`` = 16) solve one
group of eight patterns at a time, each over T'_rho to T'_2t−1 of its pattern
with the context's rho on ``in_rho``, lane i taking pattern 8g + 1 + i of group
g. The large build has four groups for eta = 5, the small one two for
eta = 4, and a lane whose pattern exceeds 2^eta − 1 is inactive. Groups are
issued at least 16 cycles apart into a two-entry result queue, so the solvers
work on the next group while the lanes score the current one.

For each group one pass reads the context's store, one word a cycle from word
0 to word ⌈n/W⌉ − 1, in which lanes past (n − 1) mod W of the last word are
masked. A pass starts only on a ready context. The read takes two register
stages, the word of every context and then the context, and the next pass
starts after the last word of the previous one has reached the lanes, so a pass
costs ⌈n/W⌉ + 3 cycles and the lanes take a group every max(16, ⌈n/W⌉ + 3)
cycles for any I. In every word each lane evaluates its locator at the
W positions with constant multipliers, marks the roots inside the codeword,
counts them and adds the confidences of roots that are not flipped in its
pattern. The positions of the flipped symbols in the row come from one
comparison of each position against the row's first position, and the erased
positions from the context's runs, each compared once a row against the row's
first position and shared by the eight lanes. The score is the sum of the
flipped confidences and that root sum, so a root on a flipped symbol is counted
once. A candidate is valid under the rules of hard decoding with erasures:
deg Lambda = L, 2·deg Lambda + rho ≤ 2t, the root count equals deg Lambda and
no root lies on an erased offset.

Erasures count zero in the score. A codeword that uses its erasures flips only
unmarked symbols and a valid candidate has no root on an erasure, so neither
sum ever holds an erased symbol. A codeword whose erasures were dropped has
rho = 0 and no runs, and its store holds its confidences as received, so it
is scored like a codeword without marks.

A three-level tree picks the valid candidate with the lowest score in the
group, and a last comparison keeps the better of it and the best of the
earlier groups. The lower pattern wins a tie at every level, because lower
lanes and earlier groups hold lower patterns.

Winner, error values and check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the search ends with a valid candidate, a ninth ``crs_bm`` solves the
winner's test syndromes again with the context's rho to obtain Lambda', and
two ``crs_key_equation`` instances multiply out the evaluator Omega' =
Lambda'·T'_p mod x^2t and the errata locator Psi' = Gamma'·Lambda'. A walk
steps Lambda' over the codeword's ⌈n/W⌉ words (the word count and the last
lane are derived from n when the context is allocated, so the walk needs no
reads) and marks every position that is a root, a flipped symbol or an erasure
of the winner. A picker emits one such position a cycle, lowest position first,
and closes the codeword with a marker that carries its context. A search
without a valid candidate sends the marker alone.

Each position goes through a Horner pipeline, one multiply and add per stage,
for Omega'(z) and Psi'_odd(z), then ``crs_gf_inv``, which gives the errata
value. The net change at the position is the flip value xor the errata value.
A value of zero fails the codeword at an error root and leaves an erasure as
received.

The check sums net·z^−(FCR+i) over all changed positions in a 32-stage
systolic chain, one multiply per stage. The scaled syndromes S' of the
received word that it compares against are found from T' and Gamma' one term a
cycle while the winner is solved. When the marker passes stage i it
compares sum i with S'_i of its context (only for i below 2t) and clears it,
so the next codeword can follow the marker directly. A change at a position
that is both flipped and corrected enters once with its net value. Such a
position never occurs in a winner, because the pattern without that flip
reaches the same word with an equal or lower score and a lower index, but the
lanes score it correctly. Positions
whose net change is zero are left out of the descriptor, and the others are
listed in position order. Up to two codewords wait for their check result.

The winner of the next codeword is solved as soon as the walk of the previous
one has ended, while its last positions are still in the error-value pipeline.
Omega' and Psi' are held in a single copy, which the Horner stages read. The
last position of a walk leaves those stages at most ``PAR``/2 + 1 cycles after
the walk ends, and the new products are stored only after the solver, which
alone takes more than ``PAR`` cycles, and both products, so a position never
reads the polynomials of another codeword.

Merge
~~~~~

Every context ends with exactly one merge, sent after the previous merge has
been answered by ``queue_chase_merge_ack_q`` or ``queue_chase_merge_drop_q``.

.. list-table:: Merged descriptor
   :header-rows: 1

   * - Outcome
     - ``fail``
     - ``rescued``
     - ``ncorr`` and ``corr``
   * - winner found and checked
     - 0
     - 1
     - net changes, offset from the first symbol and hard xor final, in offset order
   * - no valid candidate, or the check fails
     - 1
     - 0
     - zero

In the second case the merge repeats the hard failure. The entry is then
marked merged, so the output stage releases the codeword with ``uncorr`` and
without ``timeout``. ``lowconf`` is always zero, ``prof`` is the codeword's
profile, ``ers`` repeats the flags of the codeword's erasure context in both
cases, and corrections past ``ncorr`` are zero. The net changes include the
nonzero values at erasures, so ``ncorr`` counts every symbol that differs from
the received word. A codeword that was claimed
and dropped gets no merge and is released with ``timeout``.

Confidence read port
--------------------

The engine reads the confidence array of ``crs_delay_buffer`` through a port
of its own. A request is accepted in a cycle where ``delay_chase_rd_ready_q``
is high, which is every other cycle. Exactly two cycles after the acceptance
``delay_chase_rd_valid_q`` is high for one cycle with both rows of the word
that holds the requested row (rows 2a and 2a + 1), index 0 being the even row.
Rows must stay readable for 1,000 cycles after they are written. A copy
requests consecutive words until it sees the block's end row, so it may read
one word too many, which it ignores. The port serves only the copies, one read
of each block that holds a claimed codeword, which starts within about 230
cycles of the block's end on the large build.

``crs_chase`` ports
-------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and asynchronous active-low reset
   * - ``ers_chase_valid_q``
     - in
     - 1
     - Forney syndromes of a payload codeword
   * - ``ers_chase_forney_q``
     - in
     - 32·m
     - T_0 to T_31, T_0 in the low bits, zero from T_2t on
   * - ``ers_chase_gamma_q``
     - in
     - 33·m
     - Gamma_0 = 1 to Gamma_32, Gamma_0 in the low bits
   * - ``ers_chase_ctx_q``
     - in
     - ``crs_ers_ctx_t``
     - hard context (profile, codeword slot, entry and start row of the block),
       use-rule flags, and rho and runs when the erasures are used
   * - ``lrs_chase_valid_q``, ``lrs_chase_list_q``, ``lrs_chase_entry_q``
     - in
     - 1, ``crs_lrs_t [ETA_MAX-1:0]``, 8
     - least-reliable list of marked and unmarked symbols
   * - ``lrs_chase_clean_q``
     - in
     - ``crs_lrs_t [ETA_MAX-1:0]``
     - least-reliable list of unmarked symbols, with the same strobe
   * - ``chien_chase_valid_q``, ``chien_chase_entry_q``, ``chien_chase_desc_q``
     - in
     - 1, 8, ``crs_desc_t``
     - copy of the hard path's queue write
   * - ``chase_delay_rd_valid``, ``chase_delay_rd_row``
     - out
     - 1, 10
     - read request from flops, with the row's low bit zero
   * - ``delay_chase_rd_ready_q``
     - in
     - 1
     - a request is accepted in this cycle
   * - ``delay_chase_rd_valid_q``
     - in
     - 1
     - read data valid
   * - ``delay_chase_rd_conf_q``
     - in
     - [1:0] of 2·W
     - confidences of the even and odd row
   * - ``delay_chase_rd_side_q``
     - in
     - ``crs_row_side_t [1:0]``
     - sideband of the even and odd row
   * - ``chase_queue_claim_valid_q``, ``chase_queue_claim_entry_q``
     - out
     - 1, 8
     - claim of an eligible failure
   * - ``chase_queue_merge_valid_q``, ``chase_queue_merge_q``
     - out
     - 1, ``crs_merge_t``
     - merge, one outstanding at a time
   * - ``queue_chase_merge_ack_q``, ``queue_chase_merge_drop_q``
     - in
     - 1
     - answer to the merge

Cycle budget
------------

The stages below are counted for the large build with eta = 5 and t = 16. A
block holds I codewords of n symbols, so a codeword has ⌈n/W⌉ words in the
store (22 for n = 1,023, 16 for n = 768), while its block spans up to 65 valid
rows and 8 idle rows. The lanes' solver is ``crs_bm`` with two stages of 16
iterations and a latency of 41 cycles. The engine follows the solver's valid,
so a different solver latency only moves the figures.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
   * - hard result after the block's end row
     - at most 128 for I = 1, about 220 for I above 1
   * - claim and context start
     - 2
   * - confidence copy, after the block's last hard result
     - the block's rows, idle ones included, plus about 8
   * - scaled syndromes, erasure locator and contributions, from the context start
     - 38
   * - first group's solver result
     - 42
   * - lane pass, 2^eta/8 a codeword
     - words plus 3, one pass at least every 16
   * - last pass's scores and comparison
     - 9
   * - winner's solver, evaluator and errata locator
     - 53
   * - walk
     - words plus one cycle for every second and later position in a word
   * - error values
     - 27 (25 on the small build)
   * - check
     - 35
   * - merge
     - 2, then the queue's answer

The stages overlap across codewords: the contributions and the copy of the
next codeword run during the current codeword's lane passes, the lanes go
straight on to the next codeword's groups, and the next winner is solved while
the current one is being checked. A codeword occupies the lanes for 4 × 25 =
100 cycles at n = 1,023 and 4 × 19 = 76 at n = 768. The winner's solver,
walk and errata values take about 80 cycles a codeword without erasures and
about 95 with erasures near 2t, so in a burst the winner stage sets the pace
of the merges. It adds about 150 cycles after the last pass.

The hardest case is four failing codewords of one 4-way block (n = 768). The
hard result of its last codeword comes about 220 cycles after the block's end,
the copy of all four stores then takes the 73 rows of the block, and the 16
passes of 19 cycles follow, so the last search ends about 300 + 16 × 19 + 9 ≈
650 cycles and the last merge about 800 cycles after the block's end. With
erasures near 2t the lanes take the same time, while the winner stage, which
also walks and values every erasure, is slower, so the last merge comes about
840 cycles after the block's end, about 100 cycles before the lock. The
output stage fetches the block's four entries from 1,024 − 73 − ``FETCH_LEAD``
− 3 cycles after its end, about 935 in the testbench. A burst of four failures
at I = 1 is easier, because the copies take one codeword's rows each and
proceed while earlier codewords are searched. Every context is free within
about 840 cycles of its block's end, so failures of at most four in a row
followed by 31 times as many good codewords never find the four contexts busy.

The unit testbench measures three bursts (``dv/units/chase/test_chase_engine.py``,
cases ``burst_budget``, ``block_budget`` and ``erasure_budget``, run by
``make test``). The first is four single failures of the longest profile, each
split across rows with 8 idle rows. The second is one 4-way block of four
failing codewords that starts on the last lane of a row and holds 8 idle rows,
so it spans 73 rows, with hard results 217 to 220 cycles after its end. The
third is the same block with erasures in use on every codeword, rho of 28 or
29 in one to four runs, so that the lanes and the winner solve only 3 or 4
Forney syndromes. The lock column is the last cycle in which the testbench
accepts a merge.

.. list-table:: Burst of four single failures, large build, n = 1,023 (``make test``)
   :header-rows: 1

   * - Codeword
     - Hard result
     - Copy done
     - Search done
     - Merge
     - Lock
   * - 0
     - 116
     - 154
     - 306
     - 453
     - 981
   * - 1
     - 118
     - 164
     - 377
     - 524
     - 981
   * - 2
     - 110
     - 172
     - 447
     - 595
     - 980
   * - 3
     - 117
     - 180
     - 518
     - 666
     - 981

.. list-table:: Four failing codewords of one 4-way block, large build, n = 768 (``make test``)
   :header-rows: 1

   * - Codeword
     - Hard result
     - Copy done
     - Search done
     - Merge
     - Lock
   * - 0
     - 217
     - 302
     - 391
     - 532
     - 935
   * - 1
     - 218
     - 302
     - 477
     - 619
     - 935
   * - 2
     - 219
     - 302
     - 563
     - 706
     - 935
   * - 3
     - 220
     - 302
     - 649
     - 792
     - 935

.. list-table:: Four failing codewords with erasures (rho 28 and 29) of one 4-way block, large build, n = 768, t = 16, eta = 5 (``make test``)
   :header-rows: 1

   * - Codeword
     - Hard result
     - Contributions
     - Copy done
     - Search done
     - Merge
     - Lock
   * - 0
     - 217
     - 257
     - 302
     - 391
     - 548
     - 935
   * - 1
     - 218
     - 296
     - 302
     - 477
     - 646
     - 935
   * - 2
     - 219
     - 335
     - 302
     - 563
     - 740
     - 935
   * - 3
     - 220
     - 374
     - 302
     - 649
     - 836
     - 935

Each figure counts cycles from the end row of the codeword (first table) or of
the block (second and third tables). The contributions of the four contexts
are computed one after another, and each is ready well before the lanes reach
its codeword. On the small build (eta = 4) the four single failures of
n = 255 merge the last one 537 cycles after its end, the 4-way block of
n = 255 merges its last codeword 723 cycles after the block's end, and with
erasures 787 cycles after it, against a lock at 935.

Size parameters
---------------

Three unit parameters size the engine below the shipped builds, for the
layout of the unit alone and for the reduced build of the gate-level checks.
The top sets ``PAR`` to 2·``T_LIMIT``, ``FIFO_DEPTH`` to ``CHASE_QUEUE_DEPTH``
and ``CONTEXTS`` to ``CHASE_CONTEXTS``.
``PAR`` (default 32) sets the syndromes that the engine keeps, solves and
checks, the locator terms of the lanes, the walk and the error values
(``PAR``/2) and the corrections that a descriptor can take (``PAR``/2 +
``ETA_MAX``). A build with a smaller ``PAR`` decodes profiles with t up to
``PAR``/2 only. Its solvers keep their stages with ``PAR``/2 iterations a
stage on the lanes and ``PAR`` on the winner's solver, so groups are issued
``PAR``/2 cycles apart, and the Horner pipeline has ``PAR``/2 steps. The check
keeps its 32 stages, and only the first ``PAR`` of them add. ``PAR`` must be a
multiple of 4, because the odd part of the locator is evaluated from term
``PAR``/2 − 1. ``FIFO_DEPTH`` (default 32) sets the entries of the two queues
that wait for the hard result, and ``CONTEXTS`` (default 4) the number of
contexts, each with its own confidence store. Both must be powers of two.
The top stops elaboration when ``CHASE_QUEUE_DEPTH`` is below the codewords
that can wait for their hard result under its limits, or ``CHASE_CONTEXTS``
below four (Implementation, section Gate-level checks).

Checker
-------

``crs_chase_chk`` asserts the queue bounds (no push into a full queue, no pop
from an empty one, the entries of both queue heads equal to the hard result's),
at most ``CONTEXTS`` busy contexts with the stage counters (filled included) in
order, a claim only for an allocation or a drop, a merge only for a claimed
entry and only when no merge is outstanding, one answered merge per finished
context, read data at most every other cycle, a start mark on every start row
read, a lane pass only over a ready context that no copy is writing, the solver
lanes in lockstep with a reserved slot for every result, at most two codewords
waiting for the check, a winner's locator taken only after the previous walk
has ended, and a winner's Omega' and Psi' stored only when no position in the
error-value pipeline has a Horner stage left to read. Its cover points include
a rescue of a codeword that uses its erasures, a lane that rejects a candidate
for a root on an erased offset, and a winner solved while positions of the
previous walk are still in the error-value pipeline. ``crs_lrs_select_chk`` asserts the fixed latency
of a block's first list, the list order and the list bounds.
