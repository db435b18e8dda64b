Header decoder
==============

The header decoder corrects short full-length Reed-Solomon header codewords bit by
bit. It checks the hard word against the parity-check matrix, ranks the
permutations that the code allows by the confidence of their information block,
and runs a modified Fano sequential search on the binary trellis of the
systematic parity-check matrix for each of the Y best permuted words at once,
one search context per word. The method follows M. Oh, "Low complexity
bit-level soft-decision decoding for Reed-Solomon codes", PhD thesis, University
of Surrey, 1999, sections 3.3, 3.7, 4.5, 4.6, 5.3, 6.2 and 6.3.

The Python model ``crs_model.header`` is the bit-exact reference for the RTL. It
is untimed in the sense that it models no pipeline, but it fixes the action of
every context in every search cycle, so the RTL and the model stop at the same
point and return the same word, flags and counts.

Codes
-----

The first test set holds three full-length codes over the galois default
primitive polynomials. The first root exponent b of the generator polynomial
(roots α^b to α^(b+n−k−1)) is a parameter and defaults to 1.

.. list-table::
   :header-rows: 1

   * - Code
     - m
     - Polynomial
     - β
     - Information bits K
     - Trellis state bits
     - Word bits
     - Hybrid permutations
   * - RS(7,3)
     - 3
     - x³ + x + 1
     - 3
     - 9
     - 12
     - 21
     - 21
   * - RS(15,9)
     - 4
     - x⁴ + x + 1
     - 8
     - 36
     - 24
     - 60
     - 60
   * - RS(31,27)
     - 5
     - x⁵ + x² + 1
     - 3
     - 135
     - 20
     - 155
     - 155

Symbol t of a word is the coefficient of x^(n−1−t), so the k message symbols
come first and the code is systematic on symbols 0 to k − 1. Each symbol is
written on the normal basis β, β², β⁴, ..., β^(2^(m−1)), where β is the normal
element that galois returns (shown above in the integer form of the polynomial
basis). Bit q of symbol t is the coordinate on β^(2^q) and sits at bit index
t·m + q of the binary image.

The binary generator G has one row per message coordinate and starts with the
identity, G = [I | P]. The systematic parity-check matrix is H = [Pᵀ | I], with
K = m·k information bits followed by m·(n − k) parity bits. The trellis state at
depth l is the partial syndrome of the first l bits, and column b of H is stored
as an integer with row j in bit j. At depth K the state equals the parity bits
that the information bits force (bit j of the state is parity bit K + j), so the
parity part of a path is never searched.

Permutations
------------

Permutation p = j·n + i squares the word j times and then shifts it cyclically
by i. The symbol of degree e moves to degree 2^j·e + i mod n. Because squaring
on a normal basis rotates the coordinates, coordinate q of that symbol moves to
coordinate q + j mod m, and every bit keeps its own confidence. A permuted word
is a gather, ``permuted[b] = word[perm[p][b]]``.

.. list-table::
   :header-rows: 1

   * - Mode
     - Permutations
     - Count
   * - cyclic
     - j = 0, i = 0 to n − 1
     - n
   * - squaring
     - i = 0, j = 0 to m − 1
     - m
   * - hybrid
     - every j and i
     - m·n

Every permutation maps the code onto itself for any first root, since
c(x)^(2^j) has the same roots as c(x) and the code is cyclic, so all contexts
use the same H. The model checks this on every row of G. Only the identity keeps
the systematic positions, so every other permutation brings other received
symbols into the information block.

Confidence and bit metric
-------------------------

A quantizer level (0 to 7) gives the hard bit (level 4 or more) and the bit
confidence 3, 2, 1, 0, 0, 1, 2, 3. The symbol confidence is the least bit
confidence of the symbol. The ranking uses bit confidences, as described below,
so the symbol confidence is not needed by the search.

The bit metric comes from an 8-entry table of signed 8-bit integers, indexed by
2·c + d, where c is the bit confidence and d is 1 when the branch bit differs
from the hard bit. The entry with d = 0 is the agree metric and the entry with
d = 1 the disagree metric. The chosen table is the correlation table:

.. list-table::
   :header-rows: 1

   * - Confidence
     - 0
     - 1
     - 2
     - 3
   * - Agree (index 2·c)
     - 0
     - 0
     - 0
     - 0
   * - Disagree (index 2·c + 1)
     - −1
     - −3
     - −5
     - −7

With it the metric of a complete path is minus its correlation discrepancy
(defined under Reference ML decoder), so the path update keeps exactly the path
that ML would prefer among those searched. A table whose agree entries are all
zero is called zero-agree below.

Search
------

Check and ranking
~~~~~~~~~~~~~~~~~

The hard word is checked against H. A codeword is released unchanged with the
flag ``received`` and no search runs. Otherwise the information-block confidence
of every permutation of the bank's mode is the sum of the bit confidences over
bits 0 to K − 1 of the permuted word. The permutations are ranked by it, highest
first and the lower index first on equal sums, and the best Y are kept. Sequence
y is the permuted word of rank y. The thesis sums symbol confidences instead. The
bit sum is finer and is what the hardware computes.

Contexts
~~~~~~~~

Every context holds its depth l, the path metrics Λ_0 to Λ_l, the threshold T,
the branch taken at every depth, the pending branch of the current node (best,
second or none), the trellis state and its best updated path. The best branch
is the hard bit and the second branch the flipped bit. A context starts with
l = 0, Λ_0 = 0, T = 0, state zero and the best branch pending.

In every cycle each running context takes exactly one of these actions, the
first whose condition holds:

.. list-table::
   :header-rows: 1
   :widths: 18 32 50

   * - Action
     - Condition
     - Effect
   * - Path update
     - l = K and the leaf is not yet evaluated
     - Λ_N = Λ_K plus the metric of the parity bits given by the state. If no
       path is stored or Λ_N is greater than the stored metric, the path is
       stored. If Λ_N ≥ B the path is valid and the context stops. The leaf is
       marked evaluated.
   * - Forward move (extension)
     - l < K, a branch is pending and Λ_l + μ ≥ T, where μ is the branch metric
     - Λ_(l+1) = Λ_l + μ, the state takes the bit, l increases and the best
       branch is pending. If Λ_l < T + ΔT the threshold is tightened to
       ⌊Λ_(l+1)/ΔT⌋·ΔT.
   * - Backward move
     - l > 0 and Λ_(l−1) ≥ T
     - l decreases and the state drops the bit. The second branch is pending if
       the move came back from the best branch, none otherwise.
   * - Threshold change
     - otherwise
     - At l < K, T = T − ΔT and the best branch is pending. At l = K,
       T = ⌊Λ_(K−1)/ΔT⌋·ΔT, which is where repeated ΔT steps would end, so a
       rejected leaf costs one change.

T is always a multiple of ΔT and never above the metric of the current node.
A leaf reached again after a threshold change at depth K is not evaluated
again, because its result does not depend on T.

Limits and stopping
~~~~~~~~~~~~~~~~~~~

All contexts start in the same cycle and advance in lockstep, one action each
per cycle. Every action counts one step. A context stops when its step count
reaches S, when it finds a valid path, or when an extension it requests is
refused. A request is refused when the context has already made L_y extensions
or when the global count has reached 4,096. Requests in one cycle are granted in
sequence order, so the global count is exact within the cycle. A refused request
takes no step and performs nothing. At the end of a cycle in which a request was
refused by the global count, every context stops.

At the end of every cycle the contexts are scanned in rank order. The search
ends at the first valid context reached in the scan, or when the scan finds
every context stopped. It continues while the scan meets a running context
first. The search therefore takes at most S cycles, and the best-ranked valid
path never waits for a context ranked below it.

Result
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Flag
     - Word released
     - Status
   * - ``received``
     - the hard word, which is a codeword
     - no change
   * - ``valid``
     - the valid path of the best-ranked sequence that found one
     - ``corr_cnt`` = bits changed
   * - ``low_confidence``
     - the best stored path over all sequences, the better-ranked sequence on
       equal metrics
     - ``lowconf``, ``corr_cnt`` = bits changed
   * - ``failure``
     - the hard word, as no context reached depth K
     - ``uncorr``

The chosen path is mapped back through the inverse of its sequence's
permutation. The result is the mask of changed bits, the hard word XOR the
released word.

Step limit and extension budget
-------------------------------

The large build allows about 780 cycles of Fano search per header codeword.
Checking and ranking (at most 100 cycles) and loading (at most 64 cycles) are
outside this window. Twenty cycles of the window are kept for starting the
contexts, the stop decision, result selection and the return of the winning
path, so the step limit is S = 760.

The extension budget P is the number of extensions a context always completes
within S. With L_y ≤ P the step limit can never stop a context before its own
extension limit. Let F be the extensions of one context so far.

For a zero-agree table, path metrics never rise, so a tightening never raises T
and every node of the current path stays at or above T. A backward move is then
always possible below the root, so T changes only at the root after everything
above it has been searched, and each change is followed by K extensions down
the hard-decision path. Backward moves cannot outnumber extensions. Every path
update follows an extension into depth K, and a node at depth K − 1 extends at
most two leaves for each entry into it, which is itself an extension. Hence
steps ≤ F + F + 2F/3 + F/K, and

P = ⌊S / (8/3 + 1/K)⌋ = ⌊3·K·S / (8·K + 3)⌋.

For any other legal table, backward moves and path updates again cannot
outnumber extensions. The best branch passes right after a threshold change
below depth K (the agree metric is at least −ΔT), so every such change except
possibly the last precedes an extension. A rejected leaf costs at most one
threshold change, and none unless some agree entry is positive. Hence
steps ≤ (4 + λ)·F + 1, with λ = 1 when an agree entry is positive and 0
otherwise, and

P = ⌊(S − 1) / (4 + λ)⌋.

.. list-table::
   :header-rows: 1

   * - Table
     - RS(7,3)
     - RS(15,9)
     - RS(31,27)
   * - zero-agree
     - 273
     - 282
     - 284
   * - agree entries ≤ 0, not all zero
     - 189
     - 189
     - 189
   * - some agree entry positive
     - 151
     - 151
     - 151

Both bounds are checked against the model's step counts on noisy words for one
table of each kind (``test_header.py::test_limits_hold``).

Bank check rules
----------------

A bank is legal when every rule below holds. ``crs_model.header.check_settings``
returns the rules that a bank breaks.

.. list-table::
   :header-rows: 1

   * - Item
     - Rule
   * - Y
     - 1 to 16, and at most the number of permutations of the mode
   * - ΔT
     - a power of two from 1 to 64
   * - Metric table
     - 8 entries from −128 to 127, agree ≥ disagree and agree ≥ −ΔT for
       every confidence
   * - S
     - 1 to 760
   * - L_y
     - 1 to P for every sequence, with P from the table and S of the bank
   * - Sum of L_y
     - at most 4,096
   * - Code
     - at most 24 trellis state bits and 384 word bits

Under these rules the global count never refuses a request, because a context
meets its own limit first, so a legal bank stops only on its own limits. Path
metrics stay within ±49,152 (384 bits of at most 128), which fits a 17-bit
signed register, and the threshold stays above −49,152 − 64·761, which fits 18
bits.

Model interface
---------------

``decode_batch(code, levels, settings)`` decodes every row of quantizer levels
and ``decode`` one word. ``settings`` is a ``HeaderSettings`` with the fields
``limits`` (L_y, one per sequence, so Y is its length), ``delta_t``, ``bias``
(B), ``table``, ``step_limit`` (S), ``mode`` and ``global_limit``.

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
   * - ``word``, ``mask``
     - released word and changed bits, in received order
   * - ``flag``
     - 0 received, 1 valid, 2 low confidence, 3 failure
   * - ``sequence``, ``permutation``
     - rank and permutation index of the winning sequence, −1 without one
   * - ``metric``
     - Λ_N of the released path
   * - ``ranking``, ``ibc``
     - the Y permutations searched and their information-block confidence
   * - ``extensions``, ``steps``
     - per sequence, up to the end of the search
   * - ``cycles``
     - search cycles
   * - ``found``, ``best``, ``passed``
     - per sequence, a stored path, its metric and whether it was valid

Reference ML decoder
--------------------

``crs_model.header_ml.ml_decode`` finds the exact maximum-likelihood codeword of
the binary image under the correlation discrepancy, the sum of 2·c + 1 over the
bits where the codeword differs from the hard word. The weight 2·c + 1 is the
distance of the quantizer cell centre from zero in half steps, so minimising the
discrepancy maximises the correlation between the ±1 codeword and the quantized
samples. It is the metric the target uses. At 4.0 dB with the quantizer below,
the channel log-likelihood ratios of confidences 0 to 3 are 1.67, 5.02, 8.37
and 12.41 bits, close to the ratio 1 : 3 : 5 : 7, while the weights need no
knowledge of the noise. Weighting by the bare confidence would give level 3 and
level 4 bits no weight and leave many words with tied optima.

The decoder takes the K most reliable linearly independent bits (elimination in
order of falling confidence, the lower bit first on equal confidence),
re-encodes the hard bits on them, and then visits every set of flips on these
bits whose own weight does not exceed the best discrepancy found so far. Any
codeword is reached by exactly one flip set, and its discrepancy is at least the
weight of that set, so no better or equal codeword can be skipped. Ties are
counted, and the codeword with the smallest packed value (bit b weighs 2^b) is
returned. Words up to 64 bits are supported, which covers RS(7,3) and RS(15,9).

The model is checked against scoring all 512 codewords of RS(7,3), and on
RS(15,9) against every codeword within n − k symbols of the hard word (each
agrees with the hard word on some 9 symbols, so the 5,005 information sets of 9
symbols generate them all). That check is used on words where the 7 cheapest
symbol flips already cost more than the best codeword found, so no codeword
further away can compete.

Any two codewords differ in at least n − k + 1 bits, so a codeword with a
discrepancy of at most (n − k)/2 is the only ML word. With the correlation table
and B = −3 every valid RS(15,9) path is therefore the ML word.

Settings sweep
--------------

The sweep (``dv/model/header_sweep.py``) decodes one RS(15,9) set of 20,000
words, each from 36 random message bits, seed 20240915. Bits are sent
antipodally (bit 1 as +1) over AWGN with σ² = 1/(2·R·Eb/N0), R = 9/15 and
Eb/N0 = 4.0 dB, and quantized by ``crs_model.channel`` with a uniform step of
0.4 (thresholds at 0, ±0.4, ±0.8 and ±1.2). This step loses 0.6 % of the
mutual information of the best uniform 8-level step at this noise. A decoded
word agrees with ML when it is a codeword whose discrepancy equals the ML
optimum. This counts a hard word that is already a codeword, and in the 9 words
with tied optima any of the tied codewords. The ML word differs from the sent
word in 22 words. The sweep writes its full table to ``build/header/sweep.txt``.
No make target runs the sweep, so the tables below come from running the
script itself, outside CI. Only the chosen settings are measured again, by
``make header-target``.

Unless a row says otherwise, Y = 16, L_y = min(P, 256), S = 760, B = −3 and the
mode is hybrid. The tables with positive agree entries use B = 16 (scale 2) and
B = 32 (scale 4) and have P = 151. The Fano tables are the channel's Fano
metric at 4.0 dB rounded at the given scale. The correlation table at scale 2
gives exactly the results of scale 1 with ΔT doubled.

.. list-table:: Agreement (%) by metric table and ΔT
   :header-rows: 1

   * - Table
     - ΔT = 1
     - 2
     - 4
     - 8
     - 16
   * - correlation (0, −1, 0, −3, 0, −5, 0, −7)
     - 96.82
     - 98.16
     - 98.39
     - 93.49
     - 89.78
   * - confidence (0, 0, 0, −1, 0, −2, 0, −3)
     - 97.97
     - 98.00
     - 97.80
     - 97.70
     - 97.69
   * - Fano scale 1 (0, −2, 0, −5, 0, −8, 0, −12)
     - 94.93
     - 96.82
     - 98.19
     - 97.78
     - 92.77
   * - Fano scale 2 (0, −3, 1, −9, 1, −16, 1, −24)
     - 89.05
     - 91.66
     - 93.86
     - 94.83
     - 94.38
   * - Fano scale 4 (0, −7, 1, −19, 2, −32, 2, −48)
     - 85.54
     - 88.87
     - 91.72
     - 94.15
     - 95.78

.. list-table:: Decision rule B, correlation table, ΔT = 4
   :header-rows: 1

   * - B
     - −12
     - −8
     - −6
     - −4
     - −3
     - −2
     - 0
   * - Agreement (%)
     - 98.02
     - 98.37
     - 98.39
     - 98.39
     - 98.39
     - 98.39
     - 98.39
   * - Valid (%)
     - 90.06
     - 86.54
     - 79.06
     - 62.20
     - 49.19
     - 33.98
     - 0
   * - Mean cycles
     - 263
     - 268
     - 279
     - 315
     - 349
     - 394
     - 527

.. list-table:: Agreement (%) by Y and L_y, correlation table, ΔT = 4
   :header-rows: 1

   * - Y
     - L_y = 64
     - 128
     - min(P, 4096/Y)
   * - 1
     - 37.10
     - 55.60
     - 73.61 (282)
   * - 2
     - 46.27
     - 68.16
     - 84.72 (282)
   * - 4
     - 57.14
     - 80.63
     - 92.69 (282)
   * - 8
     - 68.34
     - 89.37
     - 96.65 (282)
   * - 12
     - 73.74
     - 92.51
     - 97.97 (282)
   * - 16
     - 77.05
     - 94.15
     - 98.39 (256)

Sixteen sequences with 282 extensions for the best eight and 230 for the rest
also reach 98.39 %.

.. list-table:: Agreement (%) by permutation mode and step limit
   :header-rows: 1

   * - Setting
     - Agreement
   * - cyclic, Y = 4
     - 87.78
   * - squaring, Y = 4
     - 81.01
   * - hybrid, Y = 4
     - 92.69
   * - cyclic, Y = 15, L_y = 273
     - 96.58
   * - hybrid, Y = 16
     - 98.39
   * - S = 190 (L_y = P = 70)
     - 77.05
   * - S = 380 (L_y = P = 141)
     - 95.02
   * - S = 570 (L_y = P = 211)
     - 97.68

Agreement is set by how much of the information-block space the contexts can
cover. For the same total, a few long searches do better than many short ones
(Y = 4 with 282 extensions beats Y = 16 with 64), but with L_y at P every added
sequence still helps, and 16 sequences sharing the 4,096 extensions do best.
Hybrid ranking beats either permutation alone, and ΔT of 2 to 4 units of the
correlation weight works best. B changes the flags and the cycles spent (mean
over the searched words) but not the agreement, as long as valid paths stay
within the guaranteed radius. The tables with a positive agree entry stay below
96 %. Their P is only 151, and with a small B they also accept paths that are
not the ML word.

Chosen settings and target
--------------------------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Mode
     - hybrid
   * - Y
     - 16
   * - L_y
     - 256 for every sequence (P = 282, sum 4,096)
   * - ΔT
     - 4
   * - B
     - −3
   * - Metric table
     - correlation (0, −1, 0, −3, 0, −5, 0, −7)
   * - S
     - 760

``make header-target`` runs ``dv/model/header_target.py``, which decodes the
20,000-word set with these settings and prints::

   header target: agreement 98.39% on 20000 words (target 97%)

It fails when the agreement is below 97 %. The same run prints the figures
that follow. Of the 20,000 words, 1,617 are released as received, 9,837 are
valid and 8,546 are low confidence, and none fails. The search takes 349 cycles on average over the searched words and 560
at most. The released word is the ML model's own pick in 19,677 words, and in
one more it is another codeword tied at the optimum.

The 322 misses are written to ``build/header/misses.txt`` with the received
levels, the decoded and ML words and their metrics. All of them are low
confidence, as a valid path under B = −3 is always the ML word. The rest of
this paragraph comes from an analysis of that list which no make target
runs. In every miss no ranked sequence has an information block free of the
bits where the ML word differs from the hard word. Most misses differ from
their ML word in 4 to 7 bits over 4 to 7 symbols, and their ML discrepancy (median 9) is well above that of a
typical searched word (mean 3.8). The cheapest information-block discrepancy
over the 16 sequences is 1 in 62 misses, 2 in 97, 3 in 68 and 4 or more in 95,
which the search did not reach within its extensions. The ML word is the sent
word in 314 of the misses.

Hardware
--------

``crs_hdr_dec`` implements the search on ``clk``. It takes the header rows from
the front end, decodes one header at a time and posts the result into the
header's soft-queue entry as a ``crs_hdr_desc_t`` (the changed-bit mask, the
flags and ``corr_cnt``), which ``crs_rx_out`` applies at release. The H banks are
flop arrays in ``crs_hbank``, two instances inside ``crs_regs``.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``crs_hdr_dec``
     - header capture, entry claims, sequencing, deadline and bank-in-use marks
   * - ``crs_hdr_check``
     - syndrome of the hard word against the bank's H, split into symbols, bit
       confidence sum of every symbol
   * - ``crs_hdr_rank``, ``crs_hdr_rank_lane``
     - information-block confidence of every permutation and the best Y
   * - ``crs_hdr_perm``
     - permuted words into the contexts, one symbol a cycle
   * - ``crs_hdr_search``, ``crs_hdr_ctx``
     - 16 Fano contexts, the global extension count and the stop scan
   * - ``crs_hdr_result``
     - winner, inverse permutation, mask and ``corr_cnt``

Operation
~~~~~~~~~

Every header row is captured into a 384-bit buffer of hard bits and bit
confidences. At the header's end row the decoder claims the header's queue entry.
When the decoder is idle the header is taken in the next cycle, which can be
the cycle in which the previous result is posted. A header that
ends while another is being decoded is claimed and never merged, so the queue
reports a timeout and the header is released as received. The end row leaves
the front end three edges after the header's last beat is accepted, which
gives the rule of the interface specification, section Header codes. An
overrun header has no entry and is ignored.

The check computes the 24 syndrome bits as parity trees over the masked hard word
and registers the word as 63 symbols of up to 6 bits. A codeword is posted at
once with an empty mask.

Ranking runs one lane per squaring count j (one lane in cyclic mode, m_h lanes
otherwise). A lane holds the squared degree 2^j·e of every received symbol and
steps the shift i from 0 to n_h − 1 (only i = 0 in squaring mode). For each shift
it marks the symbols that land in the information block, sums their confidence
sums in a two-stage adder tree and inserts the total into a sorted list of 16
entries, where an equal total keeps the older (lower) shift ahead. The best Y
are then taken one per cycle from the list heads, the lower lane winning on
equal totals, which is the model's order on the permutation index.

Loading feeds every context one permuted symbol a cycle, the last symbol first.
Symbol degree d of sequence y takes the received symbol of degree
2^(−j)·(d − i), a rotation of the m_h-bit degree by m_h − j, and its coordinates
are rotated by j. Each context shifts the symbol into its own word register and
the parity symbols also into a 24-bit parity register.

Each context holds its depth, Λ_l, T, the pending branch, the trellis state, the
branch taken at every depth and a window with the hard bit, confidence, H column
and taken bit of depths l − 2 to l + 1. Λ_(l−1) is recomputed as Λ_l minus the
branch metric of depth l − 1, so only Λ_l is stored. Two read ports of the
context on the word and on the bank's H rows fetch depths l + 2 and l − 3,
addressed from the registered depth. An extension shifts the window up and takes
the upper read, and a backward move shifts it down and takes the lower read, so
the action of the cycle only selects between registered and fetched taps and the
384-to-1 reads stay outside the loop that decides the move.

Each context copies the metric table and ΔT from the decoder's settings at the
start and reads only its own copy during the search. The settings do not change
during a search, and the copy keeps their fanout to the 16 contexts out of the
request. The forward test Λ_l + μ − T ≥ 0 is formed one cycle ahead, for
every node that the coming action can lead to (a start, an extension, a
backward move, a change of T), as one three-operand sum each, and the action
only selects which result is registered. This gives the same result as
comparing Λ_(l+1) with T, because Λ is a sum of at most 384 entries and never
wraps in 18 bits. Whether the depth is below K and whether the context has
made its L_y extensions are registered as well, so the extension request is a
gate of flop outputs.

A context moves its search state on its own request and not on the grant. A
refused request stops the context in the same cycle, and its search state is
not read again before the next start, so only the extension count, the step
count and the stop flag wait for the grant.

The parity-bit metrics are summed in every cycle for the state that an extension
from the current node would reach, in a balanced adder tree, and the sum is
registered. A path update always follows the extension into depth K, so the
update adds the registered sum to Λ_K and compares the result with the stored
metric and with B. No cycle is added, the contexts act in exactly the cycles of
the model and the cycle budget below is unchanged.

A request for an extension is granted when fewer contexts of lower rank request
one in the same cycle than the room left under the global count, which is
clipped to 16. The grants therefore take a prefix count of the 16 requests
rather than a chain of 13-bit increments. The next count is chosen late. The
count when the room is spent and the upper count bits plus one are formed from
the registered count, so the requests of the cycle pass only a 6-bit add and two
selects. The search counts the requests before they are gated by the scan,
which gates every context alike, and uses the grants, the stop and the count
only while the search runs. The scan of the registered valid and stop bits in
rank order gates the next cycle.

The result stage picks the first valid sequence, or the best stored metric with
the lower sequence on equal metrics, builds the mask in permuted order (the
taken branches for the information bits and the state XOR the parity hard bits
for the parity bits), maps it back symbol by symbol through the inverse
permutation and counts the changed bits.

Cycle budget
~~~~~~~~~~~~

Cycles are counted from the header's end row on the front-end output.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - take and check
     - 2
   * - ranking
     - n_h + Y + 6 (Y + 7 in squaring mode)
   * - loading
     - n_h + 3
   * - search
     - 2 + at most S
   * - result and queue write
     - 6

The steps outside the search take 2·n_h + Y + 19 cycles (n_h + Y + 20 in
squaring mode), 161 for RS(63, 59) with Y = 16, so a search of the full 760
steps posts its result 921 cycles after the end row. The decoder abandons a
search that has not ended ``DEADLINE`` − 8 cycles after the end row, which
leaves the header to the queue timeout. ``DEADLINE`` is 990: the queue fetches
the entry about 1,013 cycles after the header's first row, a small-build header
may end up to ten rows after its first row, and the remaining cycles cover the
queue's port arbitration.

Banks
~~~~~

The register layout and the bank check are given in the interface specification.
The bank check compares L_y·(8·K + 3) with 3·K·S for a zero-agree table and
L_y·(4 + λ) with S − 1 otherwise, so P is never divided out. The check runs
from the stored descriptor in four register stages:

#. the products that depend on the code, the table and S (registered while the
   bank is invalid), the used limits and their pair sums,
#. the limit products against the bound and the sums of four,
#. the sums of eight and the rule AND,
#. the total against 4,096.

A write to ``CTRL`` waits until the last descriptor write has passed all four
stages, so the write that sets valid takes the result of the current contents
and gets PSLVERR when it fails. Row and descriptor writes are enabled by the
valid and in-use flops alone, so the check never reaches the row flops. Each valid
bank presents its rows, its settings and the derived K, parity bits, word bits
and header length (``crs_hbank_desc_t``) to the decoder and the front end. The
decoder copies the settings at the take and reads the rows of the bank in use
throughout the search. The decoder marks the bank in use from the header's end
row until its result leaves, and the front end marks the banks of its current
and pending profiles and of headers between framing and its output. These marks
are datapath state and survive ``presetn``.

``HDR_SEQS`` of ``crs_regs`` and ``crs_hbank`` sets how many extension limits a
bank keeps, and its default is ``HDR_SEQ_MAX`` (16). A bank built with fewer
keeps no product for the other limits, reads them as zero and refuses a
descriptor that asks for more sequences. The top sets it from
``HDR_CONTEXTS``, so a build with fewer contexts accepts no bank that asks for
more sequences than it can search. The layout of ``crs_regs`` alone keeps two.

Limitations
-----------

With a zero-agree table a search round costs at least 2·K steps, so RS(31,27)
(K = 135) can search only about two rounds per context. It corrects the words whose errors a ranked
permutation moves out of the information block, such as errors within any n − k
neighbouring symbols, but not errors spread over the information block of every
sequence. The exact ML model packs words into 64 bits and does not cover
RS(31,27).
