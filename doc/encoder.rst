Transmit encoder
================

``crs_encoder`` turns the packed message stream of ``s_axis_tx`` into
back-to-back blocks on ``m_axis_tx``. A block holds I codewords of the
profile's interleave depth I (1, 2 or 4), so a profile with I = 1 sends single
codewords. The encoder frames each message block into beats with empty parity
slots, computes the syndromes of every message of the block with a
``crs_syndrome`` instance, solves the parity symbols as erasures at degrees 0
to 2t − 1, and writes them into their slots as the framed beats leave a delay
line of fixed length. The work is split over three sub-modules around the
shared syndrome unit, and the unit itself holds the profile handoff.

.. code-block:: text

   s_axis_tx -> crs_enc_frame -+-> crs_enc_insert (delay line, parity sets, skid) -> m_axis_tx
                               |            ^
                               +-> crs_syndrome -> crs_enc_solve
   regs_enc_commit_q, regs_enc_prof_q -> profile handoff -> enc_regs_cur_tag_q, enc_regs_pend_q

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - datapath reset, released on an edge
   * - ``rst_edge_n``
     - in
     - 1
     - edge-aligned copy of ``rst_n`` for the status flops
   * - ``s_axis_tx_tvalid``, ``s_axis_tx_tready``
     - in, out
     - 1
     - message input handshake
   * - ``s_axis_tx_tdata``
     - in
     - W·m
     - message symbols, symbol 0 first
   * - ``m_axis_tx_tvalid``, ``m_axis_tx_tready``
     - out, in
     - 1
     - codeword output handshake
   * - ``m_axis_tx_tdata``
     - out
     - W·m
     - codeword symbols
   * - ``m_axis_tx_tuser``
     - out
     - 15
     - ``crs_tx_tuser_t``: start mark, its index and the codeword's tag
   * - ``regs_enc_commit_q``
     - in
     - 1
     - commit pulse from the register block
   * - ``regs_enc_prof_q``
     - in
     - 41
     - last profile committed to the transmit side (``crs_profile_t``)
   * - ``enc_regs_cur_tag_q``
     - out
     - 8
     - tag of the current profile
   * - ``enc_regs_pend_q``
     - out
     - 1
     - a committed profile waits for adoption

Only the n, k, t, ``ilv`` and tag fields of a profile are used.

Framing
-------

A message block holds I·k symbols of the stream, and message symbol q of the
block is symbol ⌊q/I⌋ of the message of codeword q mod I. The block is sent as
I·n line symbols, line symbol q being symbol ⌊q/I⌋ of codeword q mod I. The
first I·k line symbols are therefore the message block in stream order, and the
2t parity symbols of every codeword fill the last 2t·I line symbols. The
framing stage never reorders a symbol and handles a block like a codeword of
I·n symbols with I·k message symbols.

A three-beat input queue takes the message stream. The framing stage keeps the
number of symbols and of message symbols of the open block that are not yet
framed, and derives the layout of the next beat from them: message symbols
below ``par_lo``, parity slots from ``par_lo`` to ``par_hi``, and the first
symbols of the next block from ``par_hi`` on. Every slot outside the parity
range takes the next message symbol, so a beat needs W minus its parity count
from the queue. It is framed as soon as the queue holds that many symbols, and
a beat of parity slots only needs none. The symbols are aligned in two register
stages, first a rotation of the two oldest queue entries by the number of
symbols already taken from the oldest, then a shift of the symbols behind the
parity slots. Parity slots are framed as zero.

A block starts at slot 0 when no block is open, and otherwise at the slot
behind the open block's last parity slot, which can be any slot of the beat.
The start takes the profile that its message block adopted, and its beat
carries ``sop``, ``sop_idx`` and the tag through the delay line. The beat that
holds the last symbol of a message block carries the end mark for the syndrome
unit.

Parity
------

The syndrome unit sees every framed beat once, with the block start as
``in_sop`` and the block's I on ``in_sop_ilv``, the last symbol of the message
block as ``in_eop`` and t as context. To the syndrome unit the message block
is an interleaved block of I·k symbols, so it returns one set per codeword,
codeword 0 first, with S'_i = m(alpha^(FCR+i)) for that codeword's message
polynomial m(x) of degree k − 1. The end mark sits on the last message symbol
rather than on the last parity slot because the beat with the last parity slot
may also hold the next block's first symbols and cannot be framed before they
arrive. This way every beat before the one that waits for the next message
leaves as soon as its message symbols are known.

The framed word m(x)·x^(2t) differs from the codeword only in the 2t erasures
at X_d = alpha^d, d < 2t, and its syndromes are S_i = S'_i·alpha^((FCR+i)·2t).
With the erasure locator Lambda_t(x) = prod(1 + alpha^d·x) over d < 2t and
Omega = S·Lambda_t mod x^(2t), the parity symbol of degree d is
p_d = X_d^(1−FCR)·Omega(X_d^−1) / Lambda_t'(X_d^−1).

``crs_enc_solve`` evaluates this in two engines of C cycles each, so it takes a
new syndrome set every C cycles. The syndrome unit is built with ``OUT_GAP`` =
C and holds the sets of a block until the solver can take them.

* The omega engine needs no multiplier by the locator's coefficients.
  Substituting y = alpha^(2t)·x gives Omega(x) = alpha^(2t·FCR)·[S'(y)·prod(1 +
  alpha^−f·y) mod y^(2t)] over f from 1 to 2t. A register starts at
  q_j = alpha^j·S'_j, and each of 2t steps applies
  q_j ← alpha^j·(q_j + q_(j−1)), which multiplies by one factor and rescales
  the variable at the same time. The first cycle applies 2t mod L steps with
  the start scaling, and every later cycle applies L steps. Over one cycle a
  coefficient depends on itself and the L coefficients below it, through
  constants computed at elaboration.
* The evaluation engine uses Omega(alpha^−d) = alpha^(2t·FCR)·sum over j < 2t
  of q_j·alpha^(−(d+1)·j). A power chain of constant multipliers gives L
  consecutive degrees a cycle, each from one XOR tree of 32 terms.
* Each lane then multiplies its sum by the Forney factor
  G(t, d) = alpha^(d·(1−FCR) + 2t·FCR) / Lambda_t'(alpha^−d), the only general
  multiplier of the lane. The 16 × 32 factors come from Lambda_t, which is
  expanded at elaboration for every t with the ``crs_gf_pkg`` functions.

Two message ends of single codewords lie at least 11·W − 30 symbols apart,
which is the case of a codeword with t = 1 followed by one with t = 16 and
n = 11·W. The solver therefore gets C = ⌊(11·W − 30)/W⌋ cycles a message, and
L = ⌈33/C⌉ lanes cover the 32 steps and the 32 degrees in that time. The lanes
are written into a parity set as they are solved, and the set is complete
2·C + 2 cycles after the solver takes the syndromes.

The I sets of a block are ready together, so the last of them reaches the
solver (I − 1)·C cycles after the first. The message end of a block with depth
I lies at least 2 + I·(11·W − 32) symbols, and so at least I·C beats, after
the previous one. A block therefore never finds more than the 4 − I sets of
earlier blocks still waiting, and no set waits longer than 3·C cycles behind
its block's message end. The delay line adds those 3·C cycles for every I,
which is what a single codeword pays for the interleaved blocks.

.. list-table::
   :header-rows: 1

   * - Figure
     - Large build
     - Small build
   * - cycles per message C
     - 10
     - 9
   * - lanes L
     - 4
     - 4
   * - delay line D, ``SYN_LATENCY`` + 5·C + 2 rounded up to even
     - 58 beats
     - 54 beats
   * - delay line array
     - ``crs_ram_sp``, 256 words of two 518-bit beats, 32 used
     - ``crs_ram_sp``, 256 words of two 164-bit beats, 32 used
   * - parity sets
     - 10
     - 10
   * - latency of a beat into an empty encoder, D + 5
     - 63 cycles
     - 59 cycles

The unit parameter ``PAR`` (default 32) sets the number of syndromes of a set,
of solver terms and of parity symbols in a parity set. A build with a smaller
``PAR`` encodes profiles with t up to ``PAR``/2 only and is used for the
layout of the unit alone. C, L, D and the number of parity sets are those of
32 parity symbols at every ``PAR``.

Delay line and insertion
------------------------

Every framed beat, valid or not, is written into the delay line and read D
advances of the pipeline later. The line is a one-port ``crs_ram_sp`` with two
beats a word: an even advance keeps its beat in a register and reads a word,
the odd advance writes the pair, so the port sees one access a cycle and D must
be even. Words read before the line has filled once
after reset are ignored. The beat is written in the same cycle in which the
syndrome unit takes it, and the solver counts cycles while the delay line
counts advances, so the parity of every codeword of a block is complete before
the first of the block's parity slots is read, whatever the backpressure.

Parity sets form a ring in codeword order, and the I sets of a block are
neighbours, codeword c at c places after the block's first set. Every beat
with parity slots belongs to one block, because a block is longer than its
parity. The beat carries the block's I and ``par_top``, the number of line
symbols that follow slot 0 in the block. Parity slot j holds the line symbol
that has b = ``par_top`` − j symbols of the block after it, which is parity
degree ⌊b/I⌋ of codeword I − 1 − (b mod I). The beat with the block's last
parity slot frees its I sets.

A set stays in use from its block's message end until the block's last parity
slot leaves the delay line, at most P beats plus D advances later, where
P = ⌈4·32/W⌉ is 3 (large) or 8 (small). Message ends of blocks of depth I are
at least I·C beats apart, so a window of P + D advances holds the sets of at
most 4 + ⌊(P + D)/C⌋ codewords, which gives the number of sets in the table.

Flow control
------------

The stages from the framing to the output advance together. A two-entry skid
buffer drives ``m_axis_tx``, and the pipeline holds in every cycle that starts
with both entries full. The hold is a flop, so ``m_axis_tx_tready`` reaches no
flop enable outside the skid. During a hold the syndrome unit sees no valid beat and the delay line is
neither written nor read, so nothing is lost or repeated.

``s_axis_tx_tready`` is high when the profile is loaded and the input queue has
a free entry. The queue fills and tready falls when beats with parity slots
take fewer symbols than arrive, or when the output holds the pipeline. While
``m_axis_tx_tready`` stays high, one full beat leaves every cycle for every
valid profile, across profile changes, and the input is never consumed in
parity slots. A beat leaves once all its symbols are known, so at the end of
traffic the beat that holds the start of the next codeword waits for its
message. The latency of later beats exceeds the figure in the table by the time
they wait in the input queue.

Profile handoff
---------------

The encoder keeps a current profile and a pending one. A message block adopts
as one message, so every codeword of a block has the block's profile. A
message adopts at the transfer of its first symbol, which the unit finds by
counting I·k message symbols at the input, so the adoption does not depend on
when the framing reaches the message. The framing takes the profile of a new block from the current
profile, which the next adoption cannot change before the block starts
because a message is longer than the input queue.

.. list-table::
   :header-rows: 1

   * - Event at an edge
     - Action
   * - ``regs_enc_commit_q`` high and a message's first symbol transferred
     - the message adopts ``regs_enc_prof_q``, pending is cleared
   * - first symbol transferred, no commit pulse
     - the message adopts the pending profile if there is one, else keeps the
       current one
   * - ``regs_enc_commit_q`` high while a message is open
     - ``regs_enc_prof_q`` replaces the pending profile
   * - no message open, a commit pulse or a pending profile
     - the profile becomes current at this edge
   * - first edge after ``rst_n`` is released
     - ``regs_enc_prof_q`` becomes current, pending is cleared, tready may
       rise from the next cycle

A message is open from the transfer of its first symbol until the transfer of
its last. Because the pulse comes in the cycle after the commit's APB access
at edge c, a message whose first symbol is transferred at edge c keeps the
previous profile and one transferred at edge c + 1 or later adopts the commit.
The status flops ``enc_regs_cur_tag_q`` and ``enc_regs_pend_q`` copy the
current tag and the pending flag one cycle later and are reset by
``rst_edge_n``, so a commit made while no message is open shows in the status
after edge c + 2.

Reset
-----

``rst_n`` clears the input queue, the framing state, the pipeline valid bits,
the delay-line fill count, the solver and the parity sets, so codewords in
flight are discarded and ``m_axis_tx_tvalid`` and ``s_axis_tx_tready`` are low
from the assertion. The next message starts at symbol 0 of the first beat
transferred after the release, which can be in the second cycle after it.

Checker
-------

``crs_encoder_chk`` asserts the AXI4-Stream rules on both ports (tvalid held
and data and user stable until the transfer), zero start fields on beats
without a start, no tready before the profile is loaded, a valid profile at
every adoption (including I of 1, 2 or 4 and I·n ≤ 64·W), at most one unframed
message start, no push into a full input queue or skid buffer and no pop from
an empty one, exactly one start per block at the slot where the previous block
ends with the end mark on the same beat, syndrome sets in slot order, a free
solver at every syndrome set, no write into a parity set still in use, and the
I complete parity sets of the block for every beat with parity slots.
