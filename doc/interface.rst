Interface specification
=======================

Cocos-RSFEC contains a Reed-Solomon encoder for the transmit direction and a
decoder for the receive direction, both on one clock, with an APB4 register
block that holds the code profiles. This document specifies what is seen at the
ports and in the registers. It is the reference from which the transaction-level
model and the tests are written.

Builds
------

One RTL source serves both builds through the parameters of ``crs_rsfec_top``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large build
     - Small build
     - Meaning
   * - ``GF_M``
     - 10
     - 8
     - symbol width m in bits
   * - ``BEAT_SYMS``
     - 48
     - 16
     - symbols per beat W
   * - ``N_MAX``
     - 1023
     - 255
     - longest payload codeword
   * - ``ETA_MAX``
     - 5
     - 4
     - largest number of Chase least-reliable symbols
   * - ``GF_POLY``
     - 0x409
     - 0x11D
     - primitive polynomial of GF(2^m), bit i the coefficient of x^i
   * - ``FCR``
     - 1
     - 1
     - exponent b of the first generator root
   * - ``RESET_N``, ``RESET_K``, ``RESET_TAG``
     - 544, 514, 0
     - 255, 223, 0
     - reset profile

The default polynomials are the ones that ``galois.primitive_poly(2, m)``
returns. Any primitive polynomial and any ``FCR`` may be given at build time.

Size limits
~~~~~~~~~~~

A build can also be given less decoding capacity than the shipped ones through
the size limits of ``crs_rsfec_top``. Their defaults are the values of both
shipped builds, which therefore behave as if the limits did not exist. A build
with a lower limit refuses through APB every profile and every H bank that it
cannot decode (see Profiles and H bank registers), so that what it accepts it
decodes exactly as a shipped build would.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``T_LIMIT``
     - 16
     - largest t of a profile, 1 to 16
   * - ``ILV_LIMIT``
     - 4
     - largest interleave depth I of a profile, 1, 2 or 4
   * - ``HDR_CONTEXTS``
     - 16
     - largest number Y of search sequences of an H bank, 1 to 16
   * - ``HDR_ROWS``
     - 24
     - rows of H held by a bank, the largest m_h·(n_h − k_h), up to 24
   * - ``HDR_BITS``
     - 384
     - columns of H held by a bank, the largest m_h·n_h, a multiple of 32 up
       to 384


Every profile has at most ``PAR_MAX`` = 2·``T_LIMIT`` parity symbols (32, with
t at most 16, on the shipped builds). A payload codeword uses at most
``ERS_RUNS`` = 4 runs of erasures in every build, shown in ``BUILD`` (see
Errors-and-erasures decoding). Software reads every limit from the
``BUILD`` and ``LIMITS`` registers, so it can tell what a build refuses.

The reset profile (``RESET_N``, ``RESET_K``, t = (``RESET_N`` − ``RESET_K``)/2,
I = 1, eta 0, no H bank) must pass every rule of a commit (see Profiles), and
elaboration stops otherwise. Elaboration also stops, with a message that names
the relation, when a unit parameter that the top derives from the limits or
takes from its own parameters (the replay of the root search, its codewords in
flight and root picks, and the Chase queue and contexts) cannot serve every
profile that the register block accepts.

Code definition
---------------

Field elements are m-bit vectors in the polynomial basis, with bit i the
coefficient of x^i, and the primitive element alpha is x. A codeword of length n
is sent as symbols c_0 to c_{n-1} in time order, and symbol c_j is the
coefficient of x^(n-1-j) of the codeword polynomial. The generator polynomial of
a profile with t is the product of (x + alpha^(FCR+i)) for i from 0 to 2t-1. The
encoder is systematic: the first k symbols are the message, the last 2t symbols
are the remainder of m(x) x^(2t) divided by g(x). This is the convention of
``galois.ReedSolomon(2^m − 1, 2^m − 1 − 2t, c=FCR)`` on the field built from
``GF_POLY``, used in its shortened mode with k-symbol messages.

A profile with n below 2^m - 1 is a shortened code. The hard decoder returns the
unique codeword of the shortened code within t symbol errors of the received
word, when one exists, and reports a failure otherwise. A failure is never a
wrong codeword: a received word that lies within t errors of a word of the
full-length code that is not a word of the shortened code (an error location
at or beyond n) is a failure.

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
     - the only clock
   * - ``rst_n``
     - in
     - 1
     - datapath reset, asynchronous assertion, active low
   * - ``presetn``
     - in
     - 1
     - register-block reset, asynchronous assertion, active low
   * - ``s_axis_rx_tvalid``, ``s_axis_rx_tready``
     - in, out
     - 1
     - receive input handshake
   * - ``s_axis_rx_tdata``
     - in
     - W·m·4
     - hard bits and reliabilities
   * - ``s_axis_rx_tuser``
     - in
     - 22
     - start strobe, start index and kind, burst marks
   * - ``m_axis_rx_tvalid``
     - out
     - 1
     - receive output valid, no tready
   * - ``m_axis_rx_tdata``
     - out
     - W·m
     - corrected symbols
   * - ``m_axis_rx_tuser``
     - out
     - 110
     - marks and codeword status
   * - ``s_axis_tx_tvalid``, ``s_axis_tx_tready``
     - in, out
     - 1
     - transmit input handshake
   * - ``s_axis_tx_tdata``
     - in
     - W·m
     - message symbols
   * - ``m_axis_tx_tvalid``, ``m_axis_tx_tready``
     - out, in
     - 1
     - transmit output handshake
   * - ``m_axis_tx_tdata``
     - out
     - W·m
     - codeword symbols
   * - ``m_axis_tx_tuser``
     - out
     - 15
     - start mark, index and profile tag
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``apb_paddr``
     - in
     - 14
     - byte address
   * - ``apb_pwdata``, ``apb_prdata``
     - in, out
     - 32
     - APB4 data
   * - ``apb_pstrb``, ``apb_pprot``
     - in
     - 4, 3
     - byte strobes, protection (ignored)
   * - ``apb_pready``, ``apb_pslverr``
     - out
     - 1
     - APB4 completion and error
   * - ``irq``
     - out
     - 1
     - level interrupt, active high


All AXI4-Stream ports follow the AXI4-Stream rules: a transfer happens at a
rising edge of ``clk`` where tvalid and tready are both high, and a source keeps
tvalid and its data stable until the transfer. In every data bus, symbol j of a
beat occupies bits [j·m + m - 1 : j·m] and symbol 0 is the first in time.

Receive input
~~~~~~~~~~~~~

``s_axis_rx_tdata`` bits [W·m - 1 : 0] hold the hard symbols. Bits
[W·m + 3·(j·m + i) + 2 : W·m + 3·(j·m + i)] hold the 3-bit quantizer level of
bit i of symbol j, from 0 to 7. The level only sets the bit's confidence, and
the hard bit is taken as given.

.. list-table:: Bit confidence from the quantizer level
   :header-rows: 1

   * - Level
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - Confidence
     - 3
     - 2
     - 1
     - 0
     - 0
     - 1
     - 2
     - 3

The confidence of a symbol is the minimum of the confidences of its m bits.

.. list-table:: ``s_axis_rx_tuser``
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - ``sop``
     - a codeword starts in this beat (the start strobe)
   * - 6:1
     - ``sop_idx``
     - index of the codeword's first symbol in the beat
   * - 7
     - ``kind``
     - 0 payload, 1 header
   * - 8
     - ``burst_start``
     - a marked burst starts in this beat
   * - 14:9
     - ``burst_start_idx``
     - index of the burst's first symbol in the beat
   * - 15
     - ``burst_end``
     - a marked burst ends in this beat
   * - 21:16
     - ``burst_end_idx``
     - index of the burst's last symbol in the beat


``sop_idx`` and ``kind`` are ignored when ``sop`` is low. ``s_axis_rx_tready``
is low while the datapath is in reset and for at most four cycles after
``rst_n`` is released, and high at every other time. The receive input is
never backpressured in operation.

Receive framing
~~~~~~~~~~~~~~~

Framing follows the start strobes and the profile of each codeword. Only
accepted beats carry symbols, and a cycle without a transfer is an idle cycle.

* A payload codeword opens at the strobe's symbol and contains the next n
  symbols of accepted beats, where n is the profile that the codeword adopted
  (see Profiles). It may straddle beats, and a beat can hold the end of one
  codeword and the start of the next. Under a profile with interleave depth I
  above 1 the strobe opens a block of I codewords instead (see Interleaved
  blocks), and every rule of this section that names a payload codeword
  applies to the block as a whole.
* A header codeword must start at symbol 0. Header decoding needs a valid H bank
  (see Header codes), and the bank sets the header's length.
* Symbols outside every codeword pass through unchanged.

The following are framing errors. A codeword closed by a framing error is
aborted: it is released uncorrected, it gets no decode, and the ``abort`` mark
of the output beat that closes it carries its tag and kind.

* A start strobe aborts a codeword that is still open at the strobe's symbol.
  Symbols of the strobe's beat before ``sop_idx`` belong to the aborted
  codeword, and a codeword that ends before ``sop_idx`` ends normally.
* A codeword that sees more than ``CW_GAP_MAX`` = 8 idle cycles in total
  between its strobe and its last symbol is aborted in its ninth idle cycle.
  That cycle leaves the output as a beat with ``nodata`` set.
* A header strobe that is not at symbol 0, a strobe with ``sop_idx`` of W or
  more, or a header strobe under a profile whose H bank is none or not valid is
  rejected: it opens no codeword, and its output beat has ``rej`` set, with the
  strobe's index, kind and the adopted profile's tag in the ``sop_*`` fields.
  A rejected strobe still aborts a codeword that is open at its symbol. A
  strobe with ``sop_idx`` of W or more acts after the last symbol of its beat.

A header whose last beat comes fewer than ``CW_MIN_CYCLES`` = 11 cycles after
the last beat of the previous header that was not itself an overrun is an
overrun. A header released with ``timeout`` because the decoder was busy still
counts as the previous header. An aborted header is not a previous header for
this rule. An overrun header closes normally, is released as received, and its
status has ``overrun`` set. Payload codewords cannot overrun, because a
profile has n of at least 11·W.

Receive output
~~~~~~~~~~~~~~

Every accepted beat leaves ``m_axis_rx`` exactly 1,024 cycles after it was
accepted: a beat accepted at rising edge k is sampled by the consumer at rising
edge k + 1024, in the same order, with ``m_axis_rx_tvalid`` high. An idle cycle
leaves as a cycle with ``m_axis_rx_tvalid`` low, except when it aborts a
codeword, in which case it leaves as a beat with ``nodata`` set and all data
bits zero. Corrections are applied to the symbols of the codeword in place.

.. list-table:: ``m_axis_rx_tuser``
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - ``nodata``
     - beat holds no symbols (an idle cycle that aborts a codeword)
   * - 1
     - ``sop``
     - a codeword starts in this beat
   * - 2
     - ``rej``
     - a start strobe in this beat was rejected
   * - 8:3
     - ``sop_idx``
     - first symbol of the started codeword, or the rejected strobe's index
   * - 9
     - ``sop_kind``
     - kind of the started codeword or rejected strobe
   * - 17:10
     - ``sop_tag``
     - profile tag of the started codeword or rejected strobe
   * - 18
     - ``abort``
     - a codeword was aborted in this beat
   * - 19
     - ``abort_kind``
     - kind of the aborted codeword
   * - 27:20
     - ``abort_tag``
     - profile tag of the aborted codeword
   * - 28
     - ``eop``
     - a codeword ends in this beat, with its status in bits 57:36
   * - 34:29
     - ``eop_idx``
     - last symbol of the ending codeword
   * - 35
     - ``eop_kind``
     - kind of the ending codeword
   * - 43:36
     - ``eop_tag``
     - profile tag under which the ending codeword was decoded
   * - 52:44
     - ``corr_cnt``
     - number of symbols (payload) or bits (header) changed
   * - 53
     - ``uncorr``
     - decoding failed, the codeword is released as received
   * - 54
     - ``rescued``
     - hard decoding failed and a soft decoder corrected the codeword
   * - 55
     - ``timeout``
     - a soft decode was due and missed its window, the hard result is
       released
   * - 56
     - ``lowconf``
     - header result is the best path found without passing the decision rule
   * - 57
     - ``overrun``
     - header overrun, released as received
   * - 59:58
     - ``eop_ilv``
     - log2 of the interleave depth I of the ending block, 0 for a single
       codeword or a header
   * - 61:60
     - ``abort_ilv``
     - log2 of the interleave depth of the aborted block
   * - 100:62
     - ``eop_slot``
     - status of codewords 1 to 3 of the ending block, 13 bits each, codeword
       c at bits [62 + 13·(c − 1) + 12 : 62 + 13·(c − 1)]
   * - 108:101
     - ``eop_ers``
     - erasure flags of codewords 0 to 3 of the ending block, codeword c at
       bits [102 + 2·c : 101 + 2·c], ``ers_used`` in the low bit and
       ``ers_drop`` in the high bit
   * - 109
     - ``mark_err``
     - a burst mark of this beat was ignored (a marker error)


Each ``eop_slot`` entry holds, from its low bit, ``corr_cnt`` (9 bits),
``uncorr``, ``rescued``, ``timeout`` and ``lowconf``, with the meanings of the
base fields. Bits 57:36 are the status of codeword 0 of a block (the only
codeword when I is 1). Every codeword of a block carries the block's tag
(``eop_tag``), and entries for codewords at or above I are zero.

Fields of a mark are zero when the mark is low. A beat holds at most one start
(``sop`` or ``rej``), at most one ``eop`` and at most one ``abort``. When a beat
has both ``eop`` and ``sop``, the end belongs to the older codeword if
``eop_idx`` is below ``sop_idx`` and to the codeword started in the beat
otherwise (a header that fits in one beat). An ``abort`` always belongs to the
codeword that was open before the beat's start.

For a payload codeword that ends normally, exactly one of these holds:

* the status shows ``uncorr`` and the symbols are as received,
* the released symbols are a codeword of the profile and ``corr_cnt`` counts
  the symbols that differ from the received ones.

Every output is therefore a codeword or is flagged.

Transmit direction
~~~~~~~~~~~~~~~~~~

``s_axis_tx`` carries the message symbols packed, W a beat, with no framing
marks. The encoder cuts the stream into messages of k symbols by count, in the
profile that each message adopted, and sends each as an n-symbol codeword.
Codewords on ``m_axis_tx`` are packed back to back, so a codeword can start at
any symbol of a beat and straddle beats. Every ``m_axis_tx`` beat is full: a beat
leaves once all its W symbols are known, which at the end of traffic means that
the tail of the last codeword waits for the next message.

.. list-table:: ``m_axis_tx_tuser``
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - ``sop``
     - a codeword starts in this beat
   * - 6:1
     - ``sop_idx``
     - index of its first symbol
   * - 14:7
     - ``tag``
     - profile tag of that codeword, zero when ``sop`` is low

``s_axis_tx_tready`` is low while parity symbols fill the output, while
``m_axis_tx_tready`` holds the output, and during reset. The encoder never drops
or repeats a symbol under backpressure. When ``s_axis_tx_tvalid`` and
``m_axis_tx_tready`` are high at every edge from edge T on, a full beat leaves
at every edge from T + N on, for every profile and across profile changes. N is
the latency of a beat into an empty encoder given in the transmit encoder
document, 63 cycles on the large build and 59 on the small one.

Interleaved blocks
------------------

A profile with interleave depth I of 2 or 4 sends I codewords of the same n, k
and t side by side as one block of I·n line symbols. Line symbol q of a block,
counted from 0 in time order, is symbol ⌊q/I⌋ of codeword q mod I. A burst of
up to I·t consecutive line symbols therefore puts at most t errors into each
codeword, and the hard decoder corrects it. A profile with I = 1 sends single
codewords, as the rest of this document describes.

.. list-table:: Line order of a block with I = 2
   :header-rows: 1

   * - Line symbol q
     - 0
     - 1
     - 2
     - 3
     - …
     - 2n − 2
     - 2n − 1
   * - Codeword, symbol
     - 0, 0
     - 1, 0
     - 0, 1
     - 1, 1
     - …
     - 0, n − 1
     - 1, n − 1

Receive
~~~~~~~

A payload strobe under a profile with I above 1 opens a block at ``sop_idx``,
which can be any symbol of the beat, and the block contains the next I·n
symbols of accepted beats. Every framing rule of a payload codeword holds for
the block as a whole:

* it may straddle beats, and a beat can hold the end of one block and the start
  of the next, each under its own profile and I;
* it may contain at most ``CW_GAP_MAX`` = 8 idle cycles, so it spans at most
  ⌈I·n/W⌉ + 1 + 8 cycles, and it is aborted in its ninth idle cycle;
* a strobe at a symbol inside the block aborts it.

An aborted block is released as received with none of its codewords decoded.
The ``abort`` mark of the beat that closes it carries the block's kind, tag and
``abort_ilv``. Headers are never interleaved: a header strobe opens one header
codeword, whatever the I of the profile, so an aborted header has
``abort_ilv`` zero and adds one to ``CNT_FRAMING``.

Each codeword of a block is decoded on its own, by the rules of the hard
decoder and of the Chase engine, with its symbols taken in its own order (the
least-reliable symbols of codeword c are chosen among its n symbols, the one
the earlier symbol of the codeword first among equal confidences). Corrections are
applied to the symbols in their line positions. The beat that holds the
block's last line symbol carries ``eop`` with ``eop_idx`` at that symbol,
``eop_ilv``, the block's tag, and one status for each codeword: codeword 0 in
the base status fields and codewords 1 to I − 1 in ``eop_slot``. Each codeword
is a codeword of the profile or is flagged.

The Chase guarantee (see Soft decoding of payload codewords) counts codewords
in line order, codeword 0 to I − 1 of each block and block after block. Four
failing codewords in one 4-way block followed by at least 124 codewords whose
hard decode succeeds are all decoded as the Chase rules say, and so are two
failing codewords at the end of one 2-way block and two at the start of the
next.

Transmit
~~~~~~~~

Under a profile with I above 1 the encoder takes a message block of I·k symbols
from ``s_axis_tx``. Message symbol q of the block is message symbol ⌊q/I⌋ of
codeword q mod I. It sends the block of I·n symbols in line order, so the 2t
parity symbols of all I codewords fill the block's last 2t·I line symbols. A
block starts at the symbol after the previous block or codeword ends, and
``sop`` of ``m_axis_tx_tuser`` marks its first symbol with the block's tag. The
encoder adopts a pending profile at a block start, and the output rate given
in Transmit direction holds for every I.

Profiles
--------

A profile is the set (n, k, t, eta, soft enable, H bank, interleave depth I,
``ers_max``, tag). Software writes
the shadow profile and then the ``COMMIT`` register. A commit is refused with
PSLVERR, and changes nothing, unless all of these hold:

* 1 ≤ t ≤ ``T_LIMIT`` and n − k = 2t;
* 11·W ≤ n ≤ ``N_MAX`` (528 to 1,023 on the large build, 176 to 255 on the
  small one);
* eta ≤ ``ETA_MAX``;
* I is 1, 2 or 4 (``ilv`` is not 3), I ≤ ``ILV_LIMIT`` and I·n ≤ 64·W
  (3,072 symbols on the large build, 1,024 on the small one);
* the H bank is none, or names a bank whose descriptor is valid;
* ``ers_max`` ≤ 2t (see Errors-and-erasures decoding).


The rules are checked against the shadow as it stands when the ``COMMIT`` write
completes. Writes to ``PROF_NK`` and ``PROF_CTL`` never complete with PSLVERR,
whatever field values they hold, so a t above ``T_LIMIT`` or an I above
``ILV_LIMIT`` is refused by the ``COMMIT`` write that names a direction, exactly
like an eta above ``ETA_MAX`` or an n above ``N_MAX``.

A valid commit copies the shadow into the pending profile of each direction
that it names, replacing a pending profile that no codeword has adopted yet.
The shadow can be written again at once. Each direction adopts its pending
profile:

* at the next codeword start: on the receive side, the codeword whose start
  strobe is accepted at edge c + 1 or later, where the commit's APB access
  completes at edge c; on the transmit side, the message whose first symbol is
  accepted at edge c + 1 or later;
* or as soon as no codeword is open: at edge c + 1 when none is open,
  otherwise when the open codeword ends or is aborted.

A codeword start adopts at the edge that accepts its start strobe or its first
symbol, and a codeword end at the edge after the one that transfers its last
symbol or ends the idle cycle that aborts it.

A block of an interleaved profile adopts and keeps its profile as one
codeword does, so every codeword of a block has the block's profile, and a
profile takes effect within two codeword times, where the codeword time of an
interleaved profile is the span of its block on the line.

A codeword keeps its profile from its start to its release, whatever commits
follow. The profile tag of every codeword appears at its start and end in
``m_axis_rx_tuser`` and at its start in ``m_axis_tx_tuser``, and ``STATUS``
shows the current tag of each direction. A rejected strobe reports the tag of
the profile current at the strobe.

Soft decoding of payload codewords
----------------------------------

A payload codeword whose hard decode fails is given to the Chase engine when its
profile has soft enable set and eta above zero. The engine works from the
symbol confidences and second-best symbols of the codeword.

* The least-reliable symbols are the eta symbols of the codeword with the lowest
  confidence, the earlier symbol first among equal confidences. LRS 0 is the
  first of them in that order.
* Test pattern p, for p from 1 to 2^eta − 1, replaces LRS i by its second-best
  symbol for every bit i set in p. Pattern 0 is the received word, whose hard
  decode has already failed.
* Each test word is hard decoded with the rules of the hard decoder (the
  unique codeword of the shortened code within t errors, or a failure). A
  successful decode is a candidate.
* The score of a candidate is the sum of the confidences of the symbols in the
  union of its flipped LRS positions and the positions its decode corrected,
  each position counted once.
* The candidate with the lowest score wins, and the lowest pattern index wins
  among equal scores. The winning word is released with ``rescued`` set,
  ``uncorr`` clear and ``corr_cnt`` equal to the number of symbols that differ
  from the received word.
* When no pattern gives a candidate, the codeword is released as received with
  ``uncorr`` set.

The engine holds four codewords at a time. It completes every soft decode
within the fixed latency when failing codewords arrive at most b in a row,
followed by at least 31·b codewords whose hard decode succeeds, for b up to 4.
Headers, aborted codewords and payload codewords whose profile has soft enable
clear or eta 0 count as neither. After failures that break this rule it holds
again once 1,024 cycles have passed without a failing codeword. A failing
codeword that the engine cannot take, or whose result is not ready when the
codeword is released, is released as received with ``uncorr`` and ``timeout``
set. A soft decode never replaces a successful hard decode.

Errors-and-erasures decoding
----------------------------

A PCS that knows a stretch of the line to be unreliable marks it as a burst in
``s_axis_rx_tuser``, and the decoder takes the marked symbols of a payload
codeword as erasures. A codeword with ρ erasures and ν errors on unmarked
symbols is corrected by the hard decoder when 2ν + ρ ≤ 2t. With interleaving
and ``ers_max`` at 2t, a marked line burst of up to I·2t symbols is therefore
corrected by the hard decoder, against I·t symbols unmarked.

Burst marks
~~~~~~~~~~~

A beat carries at most one start mark (``burst_start``) and one end mark
(``burst_end``), each with the index of its symbol in the beat. A burst
contains the symbols from its start mark through its end mark, both included,
and can span beats, idle cycles, codewords and blocks. An index field is
ignored when its mark is low.

The front end keeps the burst state, open or not, on every accepted beat,
whatever codeword its symbols belong to, the codeword's kind and its profile,
and also on symbols outside every codeword. Idle cycles carry no marks and
leave the state as it is. A burst can therefore open under one profile and
close under another, and it can open or close between codewords or in the
unused tail of a header's last beat.

With a burst open at the start of a beat, the beat's end mark is taken first,
and a start mark in the same beat is taken only when its index is above the
end's. With none open, the start mark is taken first, and an end mark in the
same beat is taken only when its index is at or above the start's. Every other
mark is ignored, as if it were absent, and is a marker error. These are a start
mark while a burst is open, an end mark while none is open, the two same-beat
orders that the rule above excludes, and a mark whose index is W or more. The
marks that are taken give the following.

.. list-table::
   :header-rows: 1

   * - At the beat's start
     - Marks taken
     - Marked symbols of the beat
     - After the beat
   * - none open
     - none
     - none
     - none open
   * - none open
     - start at s
     - s to W − 1
     - open
   * - none open
     - start at s, end at e ≥ s
     - s to e
     - none open
   * - open
     - none
     - 0 to W − 1
     - open
   * - open
     - end at e
     - 0 to e
     - none open
   * - open
     - end at e, start at s > e
     - 0 to e and s to W − 1
     - open

For example, with a burst open, an end mark at 4 and a start mark at 2 in one
beat close the burst after symbol 4 and raise a marker error for the start.
With none open, a start mark at 10 and an end mark at 3 open a burst at symbol
10 that stays open, and raise a marker error for the end.

The beat that carried an ignored mark leaves ``m_axis_rx`` with ``mark_err``
set, and its release sets the marker bit of ``IRQ_STATUS``. A marker error
changes nothing else. ``rst_n`` closes an open burst, so the first beat
accepted after the release starts with none open. ``presetn`` leaves the burst
state as it is.

The marks become one mark bit per symbol of every accepted beat, and every rule
below works from those bits, so a symbol is marked once however it was reached.

Profile field ``ers_max``
~~~~~~~~~~~~~~~~~~~~~~~~~

A profile holds ``ers_max``, the largest number of erasures that one of its
codewords may use, in ``PROF_NK`` [31:26]. A commit is refused with PSLVERR
when ``ers_max`` is above 2t (see Profiles), and a write to ``PROF_NK`` never
is. The reset profile has ``ers_max`` 0.

The mark bits act only on the symbols of codewords whose profile has
``ers_max`` above zero. Under a profile with ``ers_max`` 0 every codeword is
decoded exactly as the other sections describe and has both erasure flags
clear, while its marks still open and close bursts and can still be marker
errors. Under a profile with ``ers_max`` above zero:

* every bit of a marked symbol of a header codeword takes confidence 0, so the
  header decoder uses the marks through its bit metrics, and a header never
  uses erasures;
* the confidences of a payload codeword are stored as the quantizer levels give
  them, marked or not, because whether the codeword uses its erasures is known
  only at its end.

Erasures of a payload codeword
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The marked symbols of a payload codeword are taken in the codeword's own symbol
order, in which codeword c of a block holds line symbols c, c + I, c + 2·I and
so on. Their number is ρ, and they form runs of consecutive marked symbols in
that order. A line burst that lies inside a block therefore gives each of its
codewords at most one run.

The codeword uses its erasures when 1 ≤ ρ ≤ ``ers_max`` and it has at most
``ERS_RUNS`` runs. Otherwise its erasures are dropped. It is then decoded
errors-only, exactly as if it carried no marks, and its status shows
``ers_drop``. A codeword with ρ = 0 is decoded errors-only and shows neither
flag.

.. list-table:: Use of the erasures with ``ers_max`` 20 and ``ERS_RUNS`` 4
   :header-rows: 1

   * - Marked symbols of the codeword
     - ρ
     - Runs
     - Decode
     - Flag
   * - 5 to 24
     - 20
     - 1
     - with erasures
     - ``ers_used``
   * - 5 to 25
     - 21
     - 1
     - errors-only
     - ``ers_drop``
   * - 0, 1, 10, 11, 20, 21, 30, 31, 40, 41
     - 10
     - 5
     - errors-only
     - ``ers_drop``
   * - none
     - 0
     - 0
     - errors-only
     - none

Hard decoding with erasures
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Symbol j of a codeword, counted from 0 in its own order, has the locator
X_j = α^(n−1−j), and S_i = r(α^(FCR+i)) for i from 0 to 2t − 1 are the
syndromes of Code definition. A codeword that uses its erasures is decoded
from these quantities.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
   * - erasure locator Γ(x)
     - the product of (1 + X_j·x) over the erasures
   * - Forney syndromes T(x)
     - Γ(x)·S(x) mod x^(2t)
   * - error locator Λ(x) and its length L
     - Berlekamp-Massey over the 2t − ρ coefficients T_ρ to T_(2t−1), from
       Λ = 1 and L = 0
   * - evaluator Ω(x)
     - Λ(x)·T(x) mod x^(2t)
   * - errata locator Ψ(x)
     - Γ(x)·Λ(x)
   * - error roots
     - the symbols j with 0 ≤ j < n and Λ(X_j^−1) = 0
   * - value at an errata position X
     - X^(1−FCR)·Ω(X^−1) / Ψ'(X^−1), where Ψ' = Γ·Λ' at an error root and
       Γ'·Λ at an erasure

The decoded word is the received word with its value added at every error root
and every erasure. A codeword without erasures has Γ = 1 and T = S, which gives
the errors-only decode of the other sections. The decode fails when any of
these holds:

* L differs from the degree of Λ;
* the degree of Λ is above (2t − ρ)/2;
* the number of error roots differs from L;
* an error root is an erased symbol;
* Ψ' is zero at an error root or at an erasure;
* the value at an error root is zero.

A zero value at an erasure is normal and leaves the symbol as received. When a
codeword of the shortened code lies within 2ν + ρ ≤ 2t of the received word
the decoder returns it, and otherwise it returns a failure or another
codeword, so every output is still a codeword or is flagged. Note that the erasures use up the checks that detect errors
past the bound. A codeword with ρ = 2t has no syndrome left, so every such word
decodes to a codeword and an error on an unmarked symbol is never detected.
With ρ = 2t − 2, a word with two unmarked errors decodes to a wrong codeword
about n times in 2^m. An ``ers_max`` well below 2t keeps detection on the
unmarked symbols.

``corr_cnt`` counts the symbols that differ from the received ones, erasures
included, so a marked symbol that was received correctly is not counted.

Chase decoding with erasures
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A payload codeword whose hard decode fails is given to the Chase engine by the
rules of Soft decoding of payload codewords, and a codeword that uses its
erasures keeps them in its Chase decode. Two lists are kept for every
codeword, the eta least reliable unmarked symbols and the eta least reliable
marked ones, each in the order of the least-reliable symbols. At the codeword's
end one of them is chosen:

* a codeword that uses its erasures takes the unmarked list, so an erased
  symbol, whose received value does not enter the decode, is never flipped;
* any other codeword, one whose erasures were dropped included, takes the eta
  least reliable symbols of both lists, which are the least-reliable symbols of
  Soft decoding of payload codewords.

Each test word is decoded with the codeword's erasures by the rules of hard
decoding with erasures. The score of a candidate is the sum of the confidences
of its flipped symbols and its error roots, each symbol counted once, so the
erasures count zero. A codeword whose erasures were dropped is scored on its
stored confidences like a codeword without marks. The winner is chosen and
released as for any Chase decode, with ``corr_cnt`` counting every symbol that
differs from the received word. The Chase guarantee and the ``timeout`` rule
are unchanged.

Status and counters
~~~~~~~~~~~~~~~~~~~

Each codeword of an ending block reports its erasures in ``eop_ers``.

.. list-table::
   :header-rows: 1

   * - Flag
     - Set when
   * - ``ers_used``
     - the codeword was decoded with its erasures
   * - ``ers_drop``
     - the codeword had marked symbols under a profile with ``ers_max`` above
       zero and its erasures were dropped

The flags give the outcome of the use rule whatever the decode gives, so they
are also set on a codeword released with ``uncorr``, ``rescued`` or
``timeout``. They are zero for a header and for the entries of codewords at or
above I.

``CNT_ERS`` and ``CNT_ERS_DROP`` add one for each codeword with the flag, at
release like the other counters, and bits 8 and 9 of ``CNT_CLEAR`` clear them.
The marker bit of ``IRQ_STATUS`` (bit 4) is set by the release of a beat with
``mark_err`` and is cleared and enabled like the other bits.

Header codes
------------

Header codewords are decoded by the header sequential decoder from the H bank
that the codeword's profile names. A header of the full-length RS(n_h, k_h) code
over GF(2^m_h) occupies n_h·m_h bits packed into the low bits of consecutive
symbols, bit b of the header in bit b mod m of symbol ⌊b/m⌋, so it spans
⌈n_h·m_h/m⌉ symbols (at most one beat on the large build and three on the small
one). Bits of its last symbol above the header pass through unchanged. The
algorithm and its results are described in the header decoder document.

The decoder takes one header at a time. The decode time D of a header is 3
cycles when its hard word is a codeword, and 2·n_h + Y + 19 + c cycles otherwise
(n_h + Y + 20 + c in squaring mode), where c is the number of search cycles that
the header decoder document gives for the word (section Search). The decode of a
header whose last beat is accepted at edge L ends at edge L + D − 1. A header
that is not an overrun is decoded when its last beat is accepted at or after the
end of the decode before it, whatever the edge of its start strobe, and is
released with ``timeout`` when its last beat comes earlier. Overrun headers and
headers released with ``timeout`` start no decode, and ``rst_n`` ends the decode
in progress.

The result is applied to the header's bits at release, and the status of the
ending header reports it:

.. list-table::
   :header-rows: 1

   * - Result
     - Status
   * - the received word is a codeword, or a valid path was found
     - ``corr_cnt`` = bits changed
   * - best path without passing the decision rule
     - ``lowconf``, ``corr_cnt`` = bits changed
   * - no path reached the parity part
     - ``uncorr``, released as received
   * - the decoder was busy with an earlier header, or the search missed its
       deadline
     - ``timeout``, released as received

Registers
---------

Registers are 32 bits wide at word-aligned byte addresses. Transfers complete
with no wait state, except a write to a bank's ``CTRL`` (below) and a transfer
that meets ``presetn`` or the four cycles after its release (see Resets). ``PSTRB``
selects the bytes written. Unused bits of every register read as zero (for
example ``PROF_NK`` [15:10] and ``PROF_CTL`` [7:5]). An access to an address
not in the map completes with PSLVERR, reads zero and writes nothing. A write
to a read-only register is ignored without error. ``PPROT`` is ignored.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - [31:16] 0xC5EC, [15:8] m, [7:0] W
   * - 0x004
     - ``BUILD``
     - RO
     - [9:0] ``N_MAX``, [14:12] ``ETA_MAX``, [21:16] ``PAR_MAX`` (2·``T_LIMIT``),
       [26:24] ``ERS_RUNS``
   * - 0x008
     - ``LIMITS``
     - RO
     - [2:0] ``ILV_LIMIT``, [12:8] ``HDR_CONTEXTS``, [20:16] ``HDR_ROWS``,
       [31:23] ``HDR_BITS``
   * - 0x010
     - ``PROF_NK``
     - RW
     - [9:0] n, [25:16] k, [31:26] ``ers_max``
   * - 0x014
     - ``PROF_CTL``
     - RW
     - [4:0] t, [10:8] eta, [12] soft enable, [17:16] H bank (0 none, 1 bank 0,
       2 bank 1), [21:20] ``ilv``, log2 of the interleave depth I (0, 1 or 2),
       [31:24] tag
   * - 0x018
     - ``COMMIT``
     - WO
     - [0] commit to the receive side, [1] commit to the transmit side
   * - 0x01C
     - ``STATUS``
     - RO
     - [7:0] receive current tag, [15:8] transmit current tag, [16] receive
       pending, [17] transmit pending, [18] bank 0 valid, [19] bank 1 valid.
       Bits 17:0 show the datapaths' own state, or the committed profiles
       while ``rst_n`` holds the datapaths (see Resets), and have no reset
       value of their own. A read that completes at edge r shows the
       adoptions of edge r − 2 and earlier, the receive side's commits of edge
       r − 2 and earlier and the transmit side's commits of edge r − 3 and
       earlier (see Profiles for the edge of an adoption).
   * - 0x020
     - ``IRQ_STATUS``
     - W1C
     - [0] uncorrectable, [1] soft timeout, [2] framing, [3] overrun,
       [4] marker
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - [4:0] enables, same bit order as ``IRQ_STATUS``
   * - 0x030
     - ``CNT_CW``
     - RO
     - codewords released with ``eop``
   * - 0x034
     - ``CNT_CORR``
     - RO
     - corrected symbols (sum of ``corr_cnt`` of payload codewords)
   * - 0x038
     - ``CNT_RESCUE``
     - RO
     - codewords with ``rescued``
   * - 0x03C
     - ``CNT_TIMEOUT``
     - RO
     - codewords with ``timeout``
   * - 0x040
     - ``CNT_FAIL``
     - RO
     - codewords with ``uncorr``
   * - 0x044
     - ``CNT_FRAMING``
     - RO
     - framing errors (each ``abort`` and each ``rej``)
   * - 0x048
     - ``CNT_OVERRUN``
     - RO
     - codewords with ``overrun``
   * - 0x04C
     - ``CNT_CLEAR``
     - WO
     - bit i clears the counter at 0x030 + 4·i (bits 8 and 9 too)
   * - 0x050
     - ``CNT_ERS``
     - RO
     - codewords with ``ers_used``
   * - 0x054
     - ``CNT_ERS_DROP``
     - RO
     - codewords with ``ers_drop``
   * - 0x1000 to 0x1FFF
     - H bank 0
     - RW
     - see H bank registers
   * - 0x2000 to 0x2FFF
     - H bank 1
     - RW
     - see H bank registers


Reset values are zero except the shadow profile and both current profiles, which
reset to the reset profile (hbank none, soft off, eta 0, I = 1, t = (n − k)/2),
and the H bank words other than ``CTRL``, which have no reset value (see H bank
registers). ``COMMIT`` and ``CNT_CLEAR`` read as zero.

H bank registers
~~~~~~~~~~~~~~~~

Each bank window holds the systematic parity-check matrix H = [Pᵀ | I] of one
header code and its search settings. Offsets are from the window base (0x1000
for bank 0, 0x2000 for bank 1). Addresses of a window not listed below complete
with PSLVERR.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - r·0x40 + w·4 (r < ``HDR_ROWS``, w < ``HDR_BITS``/32)
     - ``H_ROW``
     - bit j holds column 32·w + j of row r of H. Columns at or above n_h·m_h
       and rows at or above m_h·(n_h − k_h) are not used. Every bit of an
       ``H_ROW`` word is stored and read back, whether or not its column and
       row are used.
   * - 0x800
     - ``CTRL``
     - [0] valid
   * - 0x804
     - ``CODE``
     - [3:0] m_h, [15:8] n_h, [23:16] k_h, [25:24] permutation mode (0 cyclic,
       1 squaring, 2 hybrid), [28] basis (0 normal, 1 polynomial)
   * - 0x808
     - ``SEARCH``
     - [4:0] Y, [14:8] ΔT, [31:16] B (two's complement)
   * - 0x80C
     - ``STEPS``
     - [9:0] step limit S
   * - 0x810, 0x814
     - ``METRIC0``, ``METRIC1``
     - metric table entries 0 to 3 and 4 to 7, entry i in byte i mod 4, each a
       two's-complement value
   * - 0x840 + 4·y (y < 16)
     - ``LIMIT_y``
     - [12:0] L_y

On a build with ``HDR_CONTEXTS`` below 16, ``LIMIT_y`` for y at or above
``HDR_CONTEXTS`` reads as zero and keeps nothing. A write to it follows the
rules of every other descriptor word: it completes with PSLVERR while the bank
is in use or valid, and without error otherwise. The bank check is computed from
the stored descriptor words in a four-cycle pipeline. A write to ``CTRL`` in the
four cycles after a write to a descriptor word of the same bank (``CODE`` to
``LIMIT_y``), or after reset, waits until the check covers the current contents:
it has up to three wait states when it follows the descriptor write back to
back, and none when three idle cycles separate them. A write of one to ``CTRL``
valid completes with PSLVERR, leaving the bank invalid, unless every rule holds:

* m_h is 2 to 6, n_h = 2^m_h − 1, 0 < k_h < n_h, m_h·(n_h − k_h) ≤
  ``HDR_ROWS`` and m_h·n_h ≤ ``HDR_BITS`` (24 and 384 on the shipped builds);
* the mode is cyclic, squaring or hybrid, and a polynomial basis is used only
  with the cyclic mode;
* 1 ≤ Y ≤ ``HDR_CONTEXTS`` (16 on the shipped builds), and Y is at most the number of permutations of the mode (n_h,
  m_h or m_h·n_h);
* ΔT is a power of two from 1 to 64;
* for every confidence c, agree ≥ disagree and agree ≥ −ΔT, where agree is entry
  2·c and disagree entry 2·c + 1;
* 1 ≤ S ≤ 760;
* 1 ≤ L_y ≤ P for every y below Y, with the extension budget P of the header
  decoder document, and the sum of L_y over y below Y is at most 4,096.

A bank is in use while the receive side's committed, current or pending profile
names it, or while a header that names it holds it. A write that completes at
edge r sees the receive side's current and pending profiles as a ``STATUS``
read does, as of the adoptions of edge r − 2 and earlier. A header holds its
bank from its start strobe until the edge in the table below, where L is the
edge of its last beat and E the end of its decode (see Header codes). A write
that completes at that edge or earlier finds the bank in use, and a later one
does not, unless something else holds the bank.

.. list-table::
   :header-rows: 1

   * - Header
     - Last write refused
   * - decoded
     - E + 5
   * - released with ``timeout`` because the decoder was busy
     - L + 6
   * - overrun
     - L + 5
   * - aborted, by a strobe whose beat is accepted at edge A or in its ninth
       idle cycle, which ends at edge A
     - A + 5
   * - any, with ``rst_n`` first sampled low at an earlier edge R
     - R

Every write to a bank in use completes with PSLVERR and changes nothing. While
a bank is valid, writes to its rows and descriptor words complete with PSLVERR, and ``CTRL`` can
clear valid when the bank is not in use. The rows and descriptor words of a bank
have no reset value. ``presetn`` clears both valid bits and keeps every row and
descriptor word, so a read after ``presetn`` returns what was last written, and
their contents after power-up are undefined until written. A header search in
flight survives ``presetn`` and keeps its bank in use.

Counters are 32 bits and saturate at 2^32 − 1. They count at release, from the
``m_axis_rx`` beat that carries the event, and a beat can add to several
counters (an ``abort`` and an ``eop`` in one beat count as one framing error and
one codeword). Counters count codewords, so the end of a block of I codewords
adds I to ``CNT_CW``, ``CNT_CORR`` adds the ``corr_cnt`` of all its codewords,
``CNT_RESCUE``, ``CNT_TIMEOUT`` and ``CNT_FAIL`` add one for each codeword with
the flag, and an ``abort`` adds the aborted block's I to ``CNT_FRAMING`` (a
``rej`` adds one). When a clear and an event meet in one cycle, the counter takes
the event's increment as if the clear came first, so no event is lost. A read in
the cycle of an event returns the value before the event.

``IRQ_STATUS`` bits are set by events at release, from any codeword of a
block: uncorrectable by ``uncorr``, soft timeout by ``timeout``, framing by ``abort`` or ``rej``, overrun by
``overrun``. A write of one clears a bit, but an event in the same cycle keeps
it set. ``irq`` is high while any bit of ``IRQ_STATUS`` and ``IRQ_ENABLE`` are
both set.

Resets
------

Both resets assert asynchronously and are released inside the block at the
second rising edge of ``clk`` at which the port is sampled high. Edges after
the release below are counted from that edge.

``rst_n`` resets both datapaths. Codewords in flight are discarded, soft work is
abandoned, and the receive output is low from the first rising edge after the
assertion until the first beat accepted after the release reaches it. A beat
presented on ``m_axis_rx`` before the assertion still completes at that edge
and counts as released, because the output's valid flag is also the event of
the counters, which must not change between edges. Both input treadies are low during
the reset. After the release each datapath takes the last committed profile of
its direction (the reset profile if none was committed) as its current profile,
before its tready rises, and nothing is pending. ``STATUS`` shows this state
from the first edge A at which ``rst_n`` is sampled low. A read that completes
at edge A + 2 or later returns the last committed tag of each direction as the
current tag with both pending bits clear, inside the reset, in the cycles
after its release and until the next commit or adoption. Registers and
counters survive ``rst_n``.

``presetn`` resets the register block alone. The shadow profile returns to the
reset profile, counters and interrupt status clear, and ``apb_pready`` is low
from the assertion until the fourth rising edge of ``clk`` after the release,
so no transfer is accepted meanwhile. Those cycles hand the reset profile to
both datapaths as a commit to both directions whose access completes at the
second edge after the release, so the first ``STATUS`` read already shows it
pending (or adopted, on a direction that was idle). Both datapaths keep
running. Codewords in flight keep their profiles, and each direction adopts
the reset profile by the rules of a commit. Events released at or before the
edge of the release are not counted and set no ``IRQ_STATUS`` bit.

The committed profiles belong to the register block and are reset with it, so
no profile survives an interval in which both resets are asserted. A datapath
released from ``rst_n`` while ``presetn`` is still asserted takes the reset
profile, and so does one released after ``presetn`` when the two were asserted
together and nothing was committed in between. The two resets can therefore be
released in either order at power-up.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - A commit and a codeword start at the same edge (a start strobe accepted,
       or a message's first symbol transferred)
     - the codeword keeps the previous profile
   * - A rejected strobe while a profile is pending
     - the strobe adopts the pending profile and reports its tag
   * - Two commits before a codeword starts
     - the later one is adopted, the earlier is never carried
   * - A commit while the other direction holds an unadopted pending profile
     - each named direction's pending profile is replaced
   * - A ``COMMIT`` write with both direction bits zero
     - no commit, and no PSLVERR whatever the shadow holds
   * - A header's last beat accepted at the edge at which the previous decode
       ends
     - the header is decoded
   * - A counter clear and an event in one cycle
     - the counter equals the event's increment
   * - A counter read and an event in one cycle
     - the read returns the value before the event
   * - An ``IRQ_STATUS`` clear and an event on the same bit in one cycle
     - the bit stays set
   * - An APB access while ``presetn`` is asserted
     - not accepted, ``apb_pready`` stays low
   * - ``presetn`` while a direction holds an unadopted pending profile
     - the pending profile is still adopted at a boundary before the release,
       and the reset profile replaces it at the release
   * - ``presetn`` and a header strobe at the same edge
     - the strobe is rejected, because the bank is no longer valid
   * - ``rst_n`` released while ``presetn`` is asserted
     - the datapaths take the reset profile at the release of ``rst_n``, and
       adopt it again, unchanged, at their next boundary after the release of
       ``presetn``
   * - A commit and the release of ``rst_n`` at the same edge
     - each datapath that the commit names takes it as its current profile at
       the release, with nothing pending
   * - With a burst open, an end mark at e and a start mark at s > e in one
       beat
     - the burst closes after symbol e and another opens at symbol s, with no
       marker error
   * - With none open, a start mark at s and an end mark at e ≥ s in one beat
     - symbols s to e are marked and no burst is open after the beat, with no
       marker error
   * - With a burst open, an end mark at e and a start mark at s ≤ e in one
       beat
     - the burst closes after symbol e, and the start mark is ignored and is a
       marker error
   * - With none open, a start mark at s and an end mark at e < s in one beat
     - a burst opens at symbol s and stays open, and the end mark is ignored and
       is a marker error
   * - ``rst_n`` while a burst is open
     - the burst is closed, and an end mark in the first beat accepted after
       the release is a marker error
   * - A burst mark in the unused tail of a header's last beat
     - the mark opens or closes the burst as on any other symbol, and only the
       header's own marked symbols take confidence 0
   * - A burst open across a change of profile between ``ers_max`` 0 and
       above zero
     - the burst state is kept, and each codeword's marked symbols act by its
       own profile's ``ers_max``

