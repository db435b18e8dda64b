Transmit encoder
================

``crs_encoder`` turns the packed message stream of ``s_axis_tx`` into
back-to-back codewords on ``m_axis_tx``. It frames each message into beats with
empty parity slots, computes the syndromes of the message with a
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
     - 39
     - last profile committed to the transmit side (``crs_profile_t``)
   * - ``enc_regs_cur_tag_q``
     - out
     - 8
     - tag of the current profile
   * - ``enc_regs_pend_q``
     - out
     - 1
     - a committed profile waits for adoption

Only the n, k, t and tag fields of a profile are used.

Framing
-------

A three-beat input queue takes the message stream. The framing stage keeps the
number of symbols and of message symbols of the open codeword that are not yet
framed, and derives the layout of the next beat from them: message symbols
below ``par_lo``, parity slots from ``par_lo`` to ``par_hi``, and the first
symbols of the next codeword from ``par_hi`` on. Every slot outside the parity
range takes the next message symbol, so a beat needs W minus its parity count
from the queue. It is framed as soon as the queue holds that many symbols, and
a beat of parity slots only needs none. The symbols are aligned in two register
stages, first a rotation of the two oldest queue entries by the number of
symbols already taken from the oldest, then a shift of the symbols behind the
parity slots. Parity slots are framed as zero.

A codeword starts at slot 0 when no codeword is open, and otherwise at the slot
behind the open codeword's last parity slot. The start takes the profile that
its message adopted, and its beat carries ``sop``, ``sop_idx`` and the tag
through the delay line. The beat that holds a message's last symbol carries the
end mark for the syndrome unit.

Parity
------

The syndrome unit sees every framed beat once, with the codeword start as
``in_sop``, the last message symbol as ``in_eop`` and t as context. Its result
is S'_i = m(alpha^(FCR+i)) for the message polynomial m(x) of degree k − 1. The
end mark sits on the last message symbol rather than on the last parity slot
because the beat with the last parity slot may also hold the next codeword's
first symbols and cannot be framed before they arrive. This way every beat
before the one that waits for the next message leaves as soon as its message
symbols are known.

The framed word m(x)·x^(2t) differs from the codeword only in the 2t erasures
at X_d = alpha^d, d < 2t, and its syndromes are S_i = S'_i·alpha^((FCR+i)·2t).
With the erasure locator Lambda_t(x) = prod(1 + alpha^d·x) over d < 2t and
Omega = S·Lambda_t mod x^(2t), the parity symbol of degree d is
p_d = X_d^(1−FCR)·Omega(X_d^−1) / Lambda_t'(X_d^−1).

``crs_enc_solve`` evaluates this in two engines of C cycles each, so it takes a
new message every C cycles.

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

Two message ends lie at least 11·W − 30 symbols apart, which is the case of a
codeword with t = 1 followed by one with t = 16 and n = 11·W. The solver
therefore gets C = ⌊(11·W − 30)/W⌋ cycles a message, and L = ⌈33/C⌉ lanes
cover the 32 steps and the 32 degrees in that time. The lanes are written into
a parity set as they are solved, and the set is complete 2·C + 2 cycles after
the solver takes the syndromes.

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
   * - delay line D = ``SYN_LATENCY`` + 2·C + 2
     - 28 beats
     - 26 beats
   * - delay line array
     - ``crs_ram_sp``, 256 words of two 514-bit beats, 16 used
     - ``crs_ram_sp``, 256 words of two 160-bit beats, 16 used
   * - parity sets
     - 3
     - 4
   * - latency of a beat into an empty encoder, D + 5
     - 33 cycles
     - 31 cycles

Delay line and insertion
------------------------

Every framed beat, valid or not, is written into the delay line and read D
advances of the pipeline later. The line is a one-port ``crs_ram_sp`` with two
beats a word: an even advance keeps its beat in a register and reads a word,
the odd advance writes the pair, so the port sees one access a cycle and D must
be even. Words read before the line has filled once
after reset are ignored. The beat is written in the same cycle in which the
syndrome unit takes it, and the solver counts cycles while the delay line
counts advances, so the parity of a codeword is complete before the first of
its parity slots is read, whatever the backpressure.

Parity sets are used in codeword order. A parity slot j of a beat takes the
symbol of degree (``par_top`` − j) mod 32 from the oldest set, ``par_top``
being the degree at slot 0, and the beat with the codeword's last parity slot
frees the set. A set stays in use from its codeword's last message symbol until
its last parity slot leaves the delay line, at most 1 (large) or 2 (small)
beats plus D + 1 advances later. Message ends are at least C beats apart, which
gives the number of sets in the table.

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

The encoder keeps a current profile and a pending one. A message adopts at the
transfer of its first symbol, which the unit finds by counting message symbols
at the input, so the adoption does not depend on when the framing reaches the
message. The framing takes the profile of a new codeword from the current
profile, which the next adoption cannot change before the codeword starts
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
every adoption, at most one unframed message start, no push into a full input
queue or skid buffer and no pop from an empty one, exactly one start per
codeword at the slot where the previous codeword ends with the end mark on the
same beat, a free solver at every syndrome result, no write into a parity set
still in use, and a complete parity set for every beat with parity slots.
