Implementation
==============

The large build is synthesized for the ASAP7 PDK at 480 MHz (a 2,083 ps
period) with OpenROAD-flow-scripts. Yosys reads the RTL through its slang
frontend and maps it to the RVT standard cells of the slow corner, and OpenSTA
then checks setup at the WC corner on the mapped netlist.

The whole block is synthesized bottom up. Each of the twelve units that
``crs_rsfec_top`` instantiates is synthesized as its own top, with the
parameter values that the top gives it in the large build. The top is then
synthesized with those units as black boxes, which leaves only the reset
synchronizers and the glue, and ``syn/link_sta.tcl`` links the glue with the
unit netlists into one design and times it with the same constraints. Paths
between units are therefore timed in the linked block, but no logic is
optimized across a unit boundary.

A module that a unit repeats is treated the same way one level down. The eight
Chase lanes (``crs_chase_lane``) and the 16 Fano contexts (``crs_hdr_ctx``) are
mapped once each as their own tops, ``crs_chase`` and ``crs_hdr_dec`` are
mapped with them as black boxes, and the timing run of each of the two units
links every instance to that one netlist. The winner search across the lanes
and the extension grant across the contexts are therefore timed in the unit
runs and again in the block. A flat run of the block did not finish
technology mapping in 46 minutes, and runs that kept the hierarchy of
``crs_chase`` and ``crs_hdr_dec`` were still mapping after two hours, because
every instance of a module is mapped again as its own copy. Neither setup is
a make target.

Running
-------

``make synth`` calls ``make -C syn synth``, which needs ``FLOW_HOME`` set to the
``flow`` directory of OpenROAD-flow-scripts. It synthesizes the repeated modules of
``LEAF_UNITS`` and every unit of ``BLOCK_UNITS`` (``syn/units.mk``), then links
and times the block, and prints
a table of all units and the block, also written to ``build/syn/summary.txt``.
Units are independent, so ``-j`` runs them side by side. Chosen units alone,
including sub-modules, are run with the ``units`` target, and the block link
alone over unit netlists already built with the ``link`` target:

.. code-block:: text

   make -C syn -j4 units UNITS="crs_syndrome crs_hdr_ctx"
   make -C syn link

Each unit runs the flow's ``synth`` target and then ``syn/sta.tcl`` on the
result. A design with black boxes stops at the flow's netlist, because the
flow's own timing step can't link it, and runs ``syn/link_sta.tcl`` instead.
That script hands the link and the timing to OpenSTA alone, because OpenROAD
also builds a database of every instance and needed more than 10 GB for the
block. Every flow output stays under ``build/syn``, with one flow variant per
top, and the log of a top is ``build/syn/<top>.log``. The run ends with an
error when any unit failed, and ``syn/summary.sh`` fails it when any unit or
the block has negative slack or a failing endpoint.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``syn/config.mk``
     - flow configuration, the parameters of each top
   * - ``syn/units.mk``
     - the units of the block and the repeated modules of each unit
   * - ``syn/crs_rsfec.sdc``
     - constraints for the block and for every unit
   * - ``syn/platform.tcl``
     - the platform's message suppressions and the timing of clear-to-Q
       arcs, sourced by every OpenROAD step
   * - ``syn/sta.tcl``
     - setup reports at the WC corner after synthesis
   * - ``syn/link_sta.tcl``, ``syn/link_timing.tcl``
     - the link of a design with its black-box netlists in OpenSTA alone, its
       cell count and area, then ``syn/sta.tcl`` at the WC corner
   * - ``syn/Makefile``, ``syn/summary.sh``
     - unit and block runs and the results table

Flow settings
-------------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - the RTL uses packed structs, packages and parameterized types
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - skips the generic ABC pass of ``synth``, because the flow maps with ABC
       to the cell library after flop mapping
   * - ``VERILOG_DEFINES``
     - ``-D CRS_ASAP7_MACROS``
     - ``crs_ram_sp`` tiles ``fakeram7_256x256`` macros
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - ``fakeram7_256x256``
     - the macro views from the platform
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - mapping at the slow corner, both corners loaded for timing
   * - ``ADDER_MAP_FILE``
     - empty
     - the platform map uses half-adder cells that are dont_use
   * - ``PLATFORM_TCL``
     - ``syn/platform.tcl`` (``override``)
     - replaces the platform's ``liberty_suppressions.tcl``, which it sources,
       and turns on clear-to-Q arcs (section Constraints)
   * - ``MACRO_PLACE_HALO``, ``GDS_ALLOW_EMPTY``
     - ``2 2``, ``fake.*``
     - for later stages, the fakeram macros have no layout
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 4,096 (flow default)
     - a larger array must use ``crs_ram_sp`` and its macros
   * - ``SYNTH_BLACKBOXES``
     - the units for ``crs_rsfec_top``, ``crs_chase_lane`` for ``crs_chase``
       and ``crs_hdr_ctx`` for ``crs_hdr_dec``, none with ``LAYOUT=1``
     - a module instantiated many times is mapped once, and the timing run
       links it. A layout maps its unit flat.

Parameters are given to the top through ``VERILOG_TOP_PARAMS``, which the flow
passes to slang as ``-G`` overrides. A parameter not listed keeps its default,
which equals the large-build value for every unit.

.. list-table::
   :header-rows: 1

   * - Top
     - Overrides
   * - ``crs_rsfec_top``
     - ``GF_M`` 10, ``BEAT_SYMS`` 48, ``N_MAX`` 1023, ``ETA_MAX`` 5,
       ``GF_POLY`` 1033, ``FCR`` 1, ``RESET_N`` 544, ``RESET_K`` 514
   * - ``crs_regs``
     - ``BEAT_SYMS`` 48, ``N_MAX`` 1023, ``ETA_MAX`` 5, ``GF_M`` 10; the
       default ``RESET_PROFILE`` equals the one the top builds
   * - ``crs_rx_front``
     - ``GF_M`` 10, ``BEAT_SYMS`` 48, ``N_MAX`` 1023
   * - ``crs_syndrome``
     - ``GF_M`` 10, ``BEAT_SYMS`` 48, ``PAR`` 32, ``GF_POLY`` 1033, ``FCR`` 1,
       ``CTX_W`` 67 (the width of ``crs_hard_ctx_t``), ``OUT_GAP`` 11
   * - ``crs_bm``
     - ``GF_M`` 10, ``GF_POLY`` 1033, ``PAR`` 32, ``STAGES`` 3,
       ``ITER_PER_STAGE`` 11, ``CTX_W`` 789 (the width of ``bm_ctx_t``)
   * - ``crs_chien_forney``, ``crs_encoder``
     - ``GF_M`` 10, ``BEAT_SYMS`` 48, ``N_MAX`` 1023, ``GF_POLY`` 1033, ``FCR`` 1
   * - ``crs_delay_buffer``
     - ``GF_M`` 10, ``BEAT_SYMS`` 48, ``LATENCY`` 1012
   * - ``crs_soft_queue``
     - none
   * - ``crs_rx_out``
     - ``GF_M`` 10, ``BEAT_SYMS`` 48
   * - ``crs_lrs_select``
     - ``GF_M`` 10, ``BEAT_SYMS`` 48, ``ETA_MAX`` 5
   * - ``crs_chase``
     - ``GF_M`` 10, ``BEAT_SYMS`` 48, ``N_MAX`` 1023, ``ETA_MAX`` 5,
       ``GF_POLY`` 1033, ``FCR`` 1
   * - ``crs_hdr_dec``
     - ``GF_M`` 10, ``BEAT_SYMS`` 48
   * - ``crs_chase_lane``
     - ``GF_M`` 10, ``BEAT_SYMS`` 48, ``ETA_MAX`` 5, ``GF_POLY`` 1033,
       ``SCORE_W`` 8
   * - ``crs_hdr_ctx``
     - none

Constraints
-----------

``clk`` is the only clock, with a 2,083 ps period and ideal latency before
clock tree synthesis. Every other port is constrained to ``clk`` on the
assumption that the neighbouring logic is registered and spends between 5 %
and 20 % of the period outside the block.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Ports
     - Value
   * - ``set_input_delay -max``
     - all inputs but ``clk``
     - 417 ps (20 %)
   * - ``set_input_delay -min``
     - all inputs but ``clk``
     - 104 ps (5 %)
   * - ``set_output_delay -max``
     - all outputs
     - 417 ps (20 %)
   * - ``set_output_delay -min``
     - all outputs
     - −104 ps (5 %)

The minimum output delay is negative, so every output must hold its value
for 104 ps after the clock edge. That is the minimum input delay that the
receiving unit assumes, so the hold budgets of the two units meet at the port.

Layout runs reference all four delays to the clock pin of one of the unit's
own flops (``-reference_pin``, the first flop clock pin by name, macros left
out) instead of the clock port. In the block the flops on the other side of a
port are leaves of the same balanced clock tree as the unit's own, so a port
path starts and ends at about the same insertion delay. A unit laid out alone
builds only its own tree. Against the ideal clock port its inputs would be
launched early and its outputs required early by the whole insertion delay,
which makes input hold and output setup pessimistic by that delay and input
setup and output hold optimistic by it. The reference pin carries the
propagated latency of the unit's tree at each corner, so both ends of a port
path see the same latency at WC and at BC, and the skew between the reference
flop and the other leaves stays in every figure. A virtual clock with a
source latency would give one latency for both corners, while the insertion
delay at BC is only about 60 % of that at WC (section Layout results).
Synthesis keeps the clock port, where the clock is ideal and the two
references are the same.

There are three timing exceptions:

* ``rst_n`` and ``presetn`` of ``crs_rsfec_top`` are false paths
  (``syn/crs_rsfec.sdc``). Both assert asynchronously and are released inside
  the block by ``crs_reset_sync`` on a clock edge, so no timed path starts at
  either port.
* The timing of the linked block after synthesis treats the paths through the
  synchronized resets ``dp_rst_n`` and ``apb_rst_n`` as false paths
  (``syn/link_timing.tcl``). Each asserts with its reset port, without a
  clock, and is one unbuffered net into every flop of its domain. Layout
  buffers it and checks it as recovery and removal.
* A unit run alone carries that reset on its ``rst_n`` port, and the paths
  from the port through the clear-to-Q arc of a flop are false paths for the
  same reason (``syn/crs_rsfec.sdc``). The recovery and removal checks from the
  port stay, and so does every path from the unit's ``rst_edge_n``.

Clear-to-Q and preset-to-Q arcs are timed in every step, which OpenSTA does
only with ``sta_preset_clear_arcs_enabled`` set. ``syn/platform.tcl`` sets it
for every OpenROAD step of the flow, and ``syn/link_timing.tcl`` and
``syn/pnr_sta.tcl`` set it too. The edge copies ``dp_rst_edge_n`` and
``apb_rst_edge_n`` assert on a clock edge and clear the flops that cross
between the two reset domains (architecture document, section Profile
handoff). A path from ``edge_s3`` of ``crs_reset_sync`` through the clear pin
of such a flop must therefore meet setup at the next edge like any other
register path.

Before placement only data pins are checked. The reset nets have no buffers
yet, so ``syn/sta.tcl`` turns off recovery and removal checks.
``syn/pnr_sta.tcl`` checks them on the routed design.

Results
-------

The figures of the current RTL are those of section Current RTL below. The
rest of this section records the run on commit b8d6aca, before
errors-and-erasures decoding. Every figure of that run is from one ``make
synth``, three tops at a time (``-j3``): the twelve units, the two repeated modules and the
linked block (the ``units`` target gives the same figures for single units).
Cells and area are the Yosys statistics of the
mapped netlist, macros included. Slack is the worst setup slack at the WC
corner after synthesis, over all paths and over register-to-register paths
alone. For ``crs_chase``, ``crs_hdr_dec`` and the block the cells and area are
those of the linked design, every instance of a lane or context counted. No
wire parasitics exist before placement, so every slack is optimistic. Run time
and peak memory are those of the flow's synthesis steps, on a machine shared
with two layouts and other builds (load 11 to 24 on 8 cores), so the run times
are long by a factor of two or more.

The run took 3 hours 17 minutes. Every unit, both repeated modules and the
linked block finished with no failing endpoint and with every report section
present. A path class that has no path in a unit (input to output in most of
them) is reported as such, not left out.

.. list-table:: Results of ``make synth``
   :header-rows: 1

   * - Unit
     - Cells
     - Area (µm²)
     - Macros
     - Worst slack (ps)
     - Register to register (ps)
     - Run time (s)
     - Peak memory (MB)
   * - ``crs_rx_front``
     - 28,739
     - 4,741
     - 0
     - 1,360
     - 1,436
     - 46
     - 355
   * - ``crs_syndrome``
     - 133,348
     - 19,352
     - 0
     - 960
     - 1,284
     - 1,828
     - 753
   * - ``crs_bm``
     - 97,891
     - 12,196
     - 0
     - 1,339
     - 1,350
     - 722
     - 496
   * - ``crs_chien_forney``
     - 355,114
     - 46,976
     - 0
     - 928
     - 928
     - 6,436
     - 3,021
   * - ``crs_delay_buffer``
     - 14,179
     - 29,493
     - 10
     - 1,188
     - 1,630
     - 38
     - 319
   * - ``crs_soft_queue``
     - 42,487
     - 11,436
     - 2
     - 815
     - 1,164
     - 243
     - 385
   * - ``crs_rx_out``
     - 128,148
     - 16,835
     - 0
     - 889
     - 1,142
     - 1,194
     - 577
   * - ``crs_lrs_select``
     - 276,163
     - 36,032
     - 0
     - 880
     - 990
     - 3,654
     - 2,330
   * - ``crs_chase`` (eight lanes linked)
     - 942,119
     - 122,958
     - 0
     - 982
     - 1,022
     - 5,217
     - 3,137
   * - ``crs_hdr_dec`` (16 contexts linked)
     - 1,267,983
     - 133,409
     - 0
     - 367
     - 367
     - 1,622
     - 1,461
   * - ``crs_encoder``
     - 256,241
     - 47,831
     - 5
     - 950
     - 950
     - 3,266
     - 1,413
   * - ``crs_regs``
     - 142,056
     - 18,841
     - 0
     - 207
     - 395
     - 2,704
     - 628
   * - ``crs_rsfec_top`` (linked block)
     - 3,684,506
     - 500,103
     - 17
     - 207
     - 367
     - 503
     - not recorded

.. list-table:: Repeated modules, mapped once and linked into their units (``make synth``)
   :header-rows: 1

   * - Module
     - Cells
     - Area (µm²)
     - Worst slack (ps)
     - Register to register (ps)
     - Run time (s)
     - Peak memory (MB)
   * - ``crs_hdr_ctx`` (one Fano context)
     - 63,910
     - 6,603
     - 431
     - 544
     - 454
     - 436
   * - ``crs_chase_lane`` (one Chase lane)
     - 16,610
     - 2,530
     - 978
     - 1,274
     - 416
     - 317

The winner search across the eight Chase lanes meets the clock in the linked
``crs_chase`` (+982 ps worst, +1,022 ps register to register). Its worst path
between flops runs from the tag of the pass stage (``pass_tag_q``) into the
first stage of lane 0 (``keep_s1``), and its worst path overall from the read
return of the delay buffer into the row mask.

The linked block meets the clock with +207 ps, the worst slack of
``crs_regs`` alone, and +367 ps register to register, that of the linked
``crs_hdr_dec``, so no path between units is worse. That run left out the
paths through all four synchronized reset nets, and the clear-to-Q arcs were
not timed. ``dp_rst_n`` and ``apb_rst_n`` each leave ``crs_reset_sync`` as
one net through one gate into thousands of pins (6,595 for the datapath
reset), because every unit was mapped with its reset as an ideal input port,
and the datapath reset put the flop behind that gate at −33,482 ps. That
figure is the delay of one unbuffered gate, not of a logic path, so the two
nets are false paths in the block's synthesis timing (section Constraints).
The run time of the block row is the wall-clock time of
the glue synthesis and the linked timing run in OpenSTA, taken from the times
of the block's log and reports, because the flow logs no time or memory for a
run in OpenSTA alone. The table that ``make synth`` prints therefore gives
the block 23 s and 216 MB, those of the glue synthesis only. The peak memory of the
linked timing run was not recorded in this run, and an earlier run of it held
12.3 GB.

Symbol interleaving grew ``crs_chien_forney`` (two evaluator banks),
``crs_lrs_select`` (one list per codeword of a block), ``crs_chase`` (the
per-context confidence store and the two-stage lane solvers), ``crs_encoder``
(parity of four codewords a block), ``crs_syndrome`` and ``crs_rx_out``.
``crs_regs`` lost 326 ps of slack to the increments of up to four codewords a
beat, which are registered and added one cycle later.

Against the run before this release's RTL changes, ``crs_bm``,
``crs_soft_queue`` and ``crs_encoder`` map to the same cell counts at their
shipped parameters. ``crs_regs`` has 1.1 % fewer cells and +207 ps instead of
+130 ps, but +395 ps instead of +491 ps between flops, ``crs_chase`` 1.1 %
fewer, ``crs_chien_forney`` 0.4 % fewer (+928 ps instead of +901 ps),
``crs_lrs_select`` 0.1 % fewer (+880 ps instead of +807 ps) and
``crs_hdr_dec`` 0.06 % more (+367 ps instead of +357 ps).

Reset edge copies
~~~~~~~~~~~~~~~~~

``dp_rst_edge_n`` and ``apb_rst_edge_n`` are timed in the linked block. Each
drives only the flops that cross between the reset domains, unbuffered from
``edge_s3`` of ``crs_reset_sync``. Their pin counts follow from fixed-width
status, profile and tag registers, so they are the same in the large and the
reduced build. In the
RTL of the large build ``dp_rst_edge_n`` clears 135 flops (111 of them the
``m_axis_rx_tvalid`` and ``m_axis_rx_tuser`` of ``crs_rx_out``) and
``apb_rst_edge_n`` clears or presets 129, all in ``crs_regs``. The figures
below are from the linked reduced block on commit 2fee58b (``make -C syn
BUILD=reduced TIMING=1 unit-crs_rsfec_top`` over the reduced unit netlists),
where synthesis removes nine constant ``m_axis_rx_tuser`` bits. The
unbuffered net adds about 200 ps to 260 ps at its DFFHQx4 driver, well inside
the slack, and the worst path through either net is not the block's worst
(+163 ps, 435,386 cells, no failing endpoint).

.. list-table:: Paths through the edge copies, linked reduced block, WC
   :header-rows: 1

   * - Net
     - Loads
     - Driver delay (ps)
     - Worst path
     - Slack (ps)
   * - ``dp_rst_edge_n``
     - 126
     - 200
     - ``m_axis_rx_tvalid`` of ``crs_rx_out`` into ``cnt_inc_q[20]`` of
       ``crs_regs``
     - +819
   * - ``dp_rst_edge_n``
     - 126
     - 200
     - ``status_live_q`` of ``crs_regs`` to ``apb_prdata[1]``
     - +927
   * - ``apb_rst_edge_n``
     - 129
     - 262
     - ``check_wait_q[2]`` of ``crs_hbank`` into ``shadow_ok_q`` of
       ``crs_regs``
     - +810
   * - ``apb_rst_edge_n``
     - 129
     - 213
     - ``hbank_valid_q`` of ``crs_hbank`` to ``apb_prdata[0]``
     - +784

Current RTL
~~~~~~~~~~~

``make synth`` ran again on commit 7842aff, whose RTL is that of the current
release, two tops at a time (``-j2``) beside layouts and tests. Every unit,
both repeated modules and the linked block meet 480 MHz at WC with no failing
endpoint. ``crs_lrs_select`` was stopped by the out-of-memory killer in that
run and was synthesized again alone (``make -C syn unit-crs_lrs_select``).
The link of ``crs_hdr_dec`` and the block's timing were run again after a
fix to ``syn/link_timing.tcl`` (``make -C syn unit-crs_hdr_dec`` and ``make
-C syn link``), and the block's timing run needed 15.3 GB, so it ran alone.
The units alone were timed without the clear-to-Q arcs, because
``syn/platform.tcl`` did not yet set its variable by its global name. The
linked ``crs_chase``, ``crs_hdr_dec`` and block were timed with them and with
the exceptions of section Constraints.

The winner stage of ``crs_chase`` changed after that run, and the unit was
synthesized again on commit 7c2a29e with its lanes linked and the clear-to-Q
arcs timed (``make -C syn unit-crs_chase_lane unit-crs_chase``). Its row
below is from that run. The block's link was not run again after the change.

.. list-table:: ``make synth`` on commit 7842aff (``crs_chase`` on 7c2a29e)
   :header-rows: 1

   * - Top
     - Cells
     - Area (µm²)
     - Macros
     - Worst slack (ps)
     - Register to register (ps)
   * - ``crs_chase_lane``
     - 17,083
     - 2,662
     - 0
     - +965
     - +1,238
   * - ``crs_hdr_ctx``
     - 63,910
     - 6,603
     - 0
     - +431
     - +544
   * - ``crs_regs``
     - 141,889
     - 18,869
     - 0
     - +175
     - +342
   * - ``crs_rx_front``
     - 55,501
     - 8,382
     - 0
     - +1,336
     - +1,369
   * - ``crs_syndrome``
     - 131,925
     - 19,202
     - 0
     - +993
     - +1,307
   * - ``crs_ers_queue``
     - 7,229
     - 1,034
     - 0
     - +1,303
     - +1,453
   * - ``crs_erasure``
     - 51,734
     - 6,862
     - 0
     - +1,036
     - +1,371
   * - ``crs_bm``
     - 114,795
     - 14,679
     - 0
     - +1,032
     - +1,308
   * - ``crs_key_equation``
     - 19,117
     - 2,594
     - 0
     - +1,354
     - +1,354
   * - ``crs_chien_forney``
     - 506,298
     - 68,464
     - 0
     - +884
     - +884
   * - ``crs_delay_buffer``
     - 14,220
     - 29,502
     - 10
     - +1,146
     - +1,631
   * - ``crs_soft_queue``
     - 53,982
     - 18,651
     - 4
     - +875
     - +1,112
   * - ``crs_lrs_select``
     - 545,179
     - 70,436
     - 0
     - +830
     - +951
   * - ``crs_chase``
     - 1,157,421
     - 150,651
     - 0
     - +741
     - +741
   * - ``crs_hdr_dec``
     - 1,267,183
     - 133,363
     - 0
     - +338
     - +338
   * - ``crs_rx_out``
     - 212,196
     - 27,236
     - 0
     - +909
     - +1,148
   * - ``crs_encoder``
     - 254,664
     - 47,613
     - 5
     - +924
     - +924
   * - ``crs_rsfec_top`` (linked block)
     - 4,537,078
     - 618,474
     - 19
     - +175
     - +322

The block's worst path runs from the pending counter increment of
``crs_regs`` (``cnt_inc_q``) through the add of a counter read to
``apb_prdata`` (+175 ps), as in ``crs_regs`` alone, and its worst path
between flops from the best path of a Fano context (``best_q``) into the
result stage of ``crs_hdr_dec`` (+322 ps). Through the edge copies, the
worst path of ``dp_rst_edge_n`` runs from the clear of ``m_axis_rx_tvalid``
in ``crs_rx_out`` into the counter increment of ``crs_regs`` (+825 ps,
126 loads, 200 ps at the unbuffered driver) and that of ``apb_rst_edge_n``
into ``shadow_ok_q`` of ``crs_regs`` (+746 ps), from ``report_checks
-through`` each net on the linked block. Against commit b8d6aca the block
has 23 % more cells, about half of them in ``crs_lrs_select`` (545,179
instead of 276,163) and ``crs_chien_forney`` (506,298 instead of 355,114).

The front end doubles with the marks, the runs of every codeword and the
zeroing of marked header bits. ``crs_chien_forney`` grows by 43 % with the
errata-value pipelines, and ``crs_lrs_select`` doubles with its second list.
The soft queue takes two more macros for descriptors of 37 corrections, and
``crs_rx_out`` compares 74 corrections a lane instead of 42.

Paths fixed in the RTL
~~~~~~~~~~~~~~~~~~~~~~

Every path found by reading the RTL or by a report was checked in the timing
reports, and each that missed was fixed in the RTL with the clock left at
2,083 ps. The only timing exceptions are those of section Constraints.

.. list-table::
   :header-rows: 1

   * - Unit and path
     - Before
     - Fix
     - After
   * - ``crs_regs``, the H-bank check summed and compared the 16 extension
       limits in the write cycle and drove ``apb_pslverr`` and the enables of
       all 9,216 row flops of a bank
     - −1,121 ps
     - the check runs in four register stages from the stored descriptor, and
       a control write that follows a descriptor write waits for it
     - +456 ps
   * - ``crs_encoder``, a two-port delay line of 16,448 bits and a 10,240-bit
       constant table stopped at the flow's memory check
     - no netlist
     - the delay line uses ``crs_ram_sp`` with two beats a word, and the table
       is split by t
     - +1,030 ps
   * - ``crs_chase``, two waiting queues in ``crs_ram_tp`` (16 × 377 and
       16 × 168 bits) stopped at the flow's memory check
     - no netlist
     - ``crs_ram_tp`` keeps its words in a packed flop array with one write
       enable each, so no memory is inferred (at this size flops cost less
       than a register-file macro and need no second port)
     - passes the memory check
   * - ``crs_hdr_ctx``, the path update summed 24 parity metrics as a chain
       of adds, then compared and loaded the best path in the same cycle
     - −1,705 ps
     - the sum is formed in a balanced tree for the state an extension
       reaches and registered at the extension into depth K, so the update
       cycle holds one add and two compares
     - +259 ps
   * - ``crs_hdr_ctx``, the move decision chose the window refill address,
       and a 384-to-1 read of the word bits and of an H column closed the
       cycle
     - −434 ps (on the first netlist)
     - the window holds depths l − 2 to l + 1, and two read ports addressed
       from the registered depth fetch l + 2 and l − 3, so the decision only
       selects the new contents (one move a cycle as before)
     - within the +259 ps above
   * - ``crs_hdr_search``, the extension grant was a chain of 16 13-bit
       increments from all contexts back into their move registers
     - not timed
     - a prefix count of the requests against the room left under 4,096
     - not timed (only in ``crs_hdr_dec``)
   * - ``crs_hdr_dec``, a bank setting bit with a fanout of 129 into the
       request of every context, then the prefix grant and the 13-bit add
       into the grant count (and the grant back into the context moves)
     - −292 ps (−240 ps into the moves), first netlist of the linked decoder
     - each context copies the metric table and ΔT at the start and tests
       the forward move as one three-operand margin, and the next grant count
       is chosen late between sums formed from the registered count
     - request 980 ps after the clock in ``crs_hdr_ctx`` alone (about
       1,220 ps before), unit slack +501 ps, linked decoder +46 ps
   * - ``crs_hdr_dec``, the forward test of a context (about 990 ps), its
       extension request, the prefix count and grant of the 16 requests and
       the grant's fanout into about 600 flops of every context
     - −70 ps (456 endpoints)
     - the forward test of every node the next action can lead to, the depth
       below K and the own-limit flag are registered, the search state moves
       on the request (a refused context stops at once), and the search
       counts the requests before the scan gates them
     - +647 ps on that path, decoder +357 ps (three flops more per context,
       +0.6 % of the decoder's area)
   * - ``crs_soft_queue`` and ``crs_rx_out``, the probe answered through a
       256-to-1 select of the live bits and start rows, from and back to
       ``probe_entry_q`` of the output stage, about 1.1 ns before wires
     - +750 ps in the unit, about 1.1 ns of logic in the block
     - the live bit and start row of the probed entry and the two above it
       are kept in flops that move with the probe, so the answer is a 2-to-1
       choice between flops
     - +925 ps
   * - ``crs_ram_sp``, the unreset read flag of the macro branch
     - control state without reset
     - reset by ``rst_n``
     - no timing change

The worst path of ``crs_regs`` had started at the counter event input
(+409 ps). One attempt to split the saturating add at the increment width was
mapped back to one ripple chain by synthesis (+416 ps), so it was reverted.
Summing the corrected counts of four codewords in the same cycle left the
counter path at +44 ps, so the increments are now registered and added one
cycle later, and a read adds the pending increment. The counter update then
had +530 ps (``make -C syn unit-crs_regs``). In ``make synth`` the worst path
of the unit, at +207 ps, runs from the pending increment through that add to
``apb_prdata``, and the worst path between flops, at +395 ps, from a stored
bank descriptor through the product of the extension bound into
``bound_rhs_q``, which is loaded only while the bank is not valid.

The H banks of ``crs_regs`` hold 18,432 bits in flops, because each of the 16
Fano contexts reads two columns of H in every cycle.

Erasure units
~~~~~~~~~~~~~

The five units of errors-and-erasures decoding (architecture document,
section Erasure units) were first synthesized alone as their own tops, before
they were instantiated in the block, with the flow and constraints of the block
units. The figures of this section are from that run, and the section Units
changed by errors-and-erasures decoding gives those of the linked RTL. Their overrides are the ``PARAMS_<unit>`` entries of ``syn/config.mk``,
at the large build's field and beat, with 32 parity symbols and the 61-bit
context of ``crs_hard_ctx_t`` as their testbenches set them. The figures below
are from ``make -C syn units UNITS=crs_chien_errata`` and ``make -C syn -j2
units UNITS="crs_erasure crs_rx_runs crs_key_equation crs_rx_marks"`` on
commit 37eca5b. Cells and area are those of the mapped netlist, and slack is
the setup slack at the WC corner after synthesis, before any wire delay.

.. list-table:: Erasure units alone (``make -C syn units``)
   :header-rows: 1

   * - Unit
     - Overrides
     - Cells
     - Area (µm²)
     - Worst slack (ps)
     - Register to register (ps)
     - Run time (s)
     - Peak memory (MB)
   * - ``crs_rx_marks``
     - ``BEAT_SYMS`` 48
     - 536
     - 64
     - 1,217
     - 1,658
     - 19
     - 283
   * - ``crs_rx_runs``
     - ``BEAT_SYMS`` 48
     - 25,859
     - 3,489
     - 1,198
     - 1,392
     - 180
     - 531
   * - ``crs_erasure``
     - ``GF_M`` 10, ``GF_POLY`` 1033, ``PAR`` 32, ``STAGES`` 3,
       ``ITER_PER_STAGE`` 11, ``CTX_W`` 61
     - 50,505
     - 6,643
     - 1,030
     - 1,368
     - 231
     - 393
   * - ``crs_key_equation``
     - ``GF_M`` 10, ``GF_POLY`` 1033, ``PAR`` 32, ``FOLD_CYCLES`` 11,
       ``CTX_W`` 61
     - 16,516
     - 2,149
     - 1,349
     - 1,349
     - 71
     - 320
   * - ``crs_chien_errata``
     - ``GF_M`` 10, ``GF_POLY`` 1033, ``FCR`` 1, ``PAR`` 32, ``POINTS`` 3,
       ``ROOTS`` 2, ``CTX_W`` 61
     - 149,064
     - 20,709
     - 1,177
     - 1,205
     - 465
     - 630

Every unit meets the 2,083 ps clock at the WC corner with no failing
endpoint, so no path was pipelined and every latency in the architecture
document stands. The outputs leave from flops, with at least +1,448 ps. The
run times and peak memory are those of the flow's synthesis steps on a machine
shared with other synthesis, layout and simulation runs (load average 10 to 19
on 8 cores while these ran), so the run times are longer than on an idle
machine.

.. list-table:: Worst paths of the erasure units
   :header-rows: 1

   * - Unit
     - Worst path from an input
     - Worst path between flops
   * - ``crs_rx_marks``
     - ``in_marks`` into the mark bits (+1,217 ps)
     - the open-burst flag into the mark bits (+1,658 ps)
   * - ``crs_rx_runs``
     - ``in_marks`` into the lane-to-position select (+1,198 ps)
     - start index and depth of stage 4 through the open block's base into
       stage 5 (+1,392 ps)
   * - ``crs_erasure``
     - the codeword length through the exponent n − 1 − j into the first
       exponentiator stage (+1,030 ps)
     - a step's locator through its multipliers into Γ and T (+1,368 ps)
   * - ``crs_key_equation``
     - ``in_valid`` into the Ω accumulators (+1,415 ps)
     - the fold count through the operand select, a multiplier and the
       accumulation into Ω (+1,349 ps)
   * - ``crs_chien_errata``
     - ``in_cw_ers`` through the run bounds into the input register
       (+1,177 ps)
     - the queue's issue pointer through the erasure and root counts of the
       issue into the root read pointer (+1,205 ps)

The first run of ``crs_chien_errata``, on commit b931b04, stopped at the
flow's memory check and gave no netlist. Yosys had inferred the side band that
follows the points through the 32 register stages from the exponent to the
values (``side_q``, an unpacked array written stage by stage) as one memory of
6,592 bits, over the 4,096 of ``SYNTH_MEMORY_MAX_BITS``. The side band is now a
packed array and maps to flops like the unit's other delay lines, with the same
logic and latency. After the
change the unit's testbench passed in all three of its configurations
(``pytest -n 2 dv/units/chien_errata``), and Verilator ``-Wall`` and slang
report nothing on the unit at its defaults.

None of the five units has been linked into the block or laid out, so the
paths to their neighbours, wire delay and the buffering of their resets are
not yet timed. The port budgets of the section Constraints stand in for the
neighbours.

Layout
------

Each unit is placed and routed on its own with the flow's stock steps, from the
same ``syn/config.mk`` and ``syn/crs_rsfec.sdc`` as synthesis, with the port
delays referenced to one of the unit's flops (section Constraints). A unit that
maps to more than about 30,000 cells at its large-build parameters is laid out
at the overrides ``PNR_PARAMS_<unit>`` of ``syn/config.mk``. Such a unit keeps
its field and its pipeline. A unit whose logic widens with the beat takes fewer
symbols a beat, so every register stage and every path that does not widen with
the beat is laid out as in the block. Paths that grow with the beat (XOR trees
over the symbols of a beat, the beat-wide multiplexers) are shorter than in the
block, so their slack is an upper bound.

Most of the large units are made up of state that does not shrink with the
beat, much of it added by symbol interleaving for every codeword slot,
descriptor or codeword in flight. These units also take unit parameters, each
with the shipped value as its default. ``crs_rx_out`` and ``crs_soft_queue``
keep the first four corrections of a descriptor (``CORR_LIMIT``), which held 21 when they were laid out and holds 37 since errors-and-erasures decoding, and
the queue cuts its header masks to the same bits. ``crs_lrs_select`` keeps two
codeword slots of two symbols each (``SLOTS``, ``ETA_MAX``), and the H banks of
``crs_regs`` hold 18 rows of 32 bits and keep the extension limits of two
sequences (``HDR_ROWS``, ``HDR_BITS``, ``HDR_SEQS``). ``crs_syndrome``,
``crs_bm``, ``crs_encoder`` and ``crs_chase`` take a lower code limit
(``PAR``), and ``crs_chien_forney`` a lower locator degree (``T_LIMIT``), so
these layouts correct fewer errors than the block. ``crs_bm`` also carries a
context of 61 bits instead of the block's 789 (``CTX_W``). The register stages stay
except where noted below, and the sums and selections over fewer corrections,
lists, limits, parity symbols or locator terms are shorter than in the block.

``crs_chase`` and ``crs_hdr_dec`` are laid out flat, with their repeated
modules inside them at a reduced count, instead of as glue beside
``crs_chase_lane`` and ``crs_hdr_ctx``, because the flow places and routes one
netlist. ``crs_chase`` keeps one solver lane (``LANES`` 1, which needs
``ETA_MAX`` 1), and ``crs_hdr_dec`` keeps one Fano context over H banks of
18 rows of 32 bits. The winner search across the lanes is therefore narrower
than in the block, and the grant and winner choice across the contexts are
left out. ``crs_hdr_ctx`` is also
laid out on its own, with all 24 rows at 80 bits a row, so that one context is
laid out with both read ports and every register stage. Each read port then
selects from 80 bits instead of 384, two levels of selection fewer than in the
block. The two starts at 160 bits a row (30,955 cells) stopped before routing.

``crs_delay_buffer`` at full size (ten macros) was stopped twice by the
out-of-memory killer in detailed routing. It is laid out at the beat of the
small build, 16 symbols of 8 bits (``GF_M`` 8, ``BEAT_SYMS`` 16), with the same
macro kind, the same two banks of paired columns, the same scripted placement
and the same pipeline, and with three columns of macros instead of five (six
macros). The full size is covered by ``make synth`` only.

.. list-table:: Layout parameters
   :header-rows: 1

   * - Unit
     - Overrides
     - Cells
   * - ``crs_rx_front``
     - ``GF_M`` 10, ``BEAT_SYMS`` 16, ``N_MAX`` 1023
     - 10,935
   * - ``crs_syndrome``
     - ``GF_M`` 10, ``BEAT_SYMS`` 4, ``PAR`` 8, ``GF_POLY`` 1033, ``FCR`` 1,
       ``CTX_W`` 67, ``OUT_GAP`` 11 (t = 4)
     - 19,571
   * - ``crs_rx_out``
     - ``GF_M`` 10, ``BEAT_SYMS`` 4, ``CORR_LIMIT`` 4
     - 20,713
   * - ``crs_chien_forney``
     - ``GF_M`` 10, ``BEAT_SYMS`` 4, ``N_MAX`` 1023, ``GF_POLY`` 1033, ``FCR`` 1,
       ``T_LIMIT`` 2, ``REPLAY_LATENCY`` 64, ``TAGS`` 8, ``PICKS`` 1
     - 35,887
   * - ``crs_encoder``
     - ``GF_M`` 10, ``BEAT_SYMS`` 8, ``N_MAX`` 1023, ``GF_POLY`` 1033, ``FCR`` 1,
       ``PAR`` 4 (t = 2)
     - 27,427
   * - ``crs_lrs_select``
     - ``GF_M`` 10, ``BEAT_SYMS`` 16, ``ETA_MAX`` 2, ``SLOTS`` 2
     - 31,945
   * - ``crs_bm``
     - ``GF_M`` 10, ``GF_POLY`` 1033, ``PAR`` 8, ``STAGES`` 3,
       ``ITER_PER_STAGE`` 4, ``CTX_W`` 61 (t = 4)
     - 30,797
   * - ``crs_hdr_ctx``
     - ``BITS`` 80 (all 24 rows)
     - 21,153
   * - ``crs_hdr_dec``
     - ``GF_M`` 10, ``BEAT_SYMS`` 48, ``HDR_CONTEXTS`` 1, ``HDR_ROWS`` 18,
       ``HDR_BITS`` 32
     - 22,949
   * - ``crs_chase``
     - ``GF_M`` 10, ``BEAT_SYMS`` 4, ``N_MAX`` 63, ``ETA_MAX`` 1,
       ``GF_POLY`` 1033, ``FCR`` 1, ``LANES`` 1, ``PAR`` 4, ``FIFO_DEPTH`` 2,
       ``CONTEXTS`` 2 (t = 2)
     - 45,917
   * - ``crs_regs``
     - ``BEAT_SYMS`` 48, ``N_MAX`` 1023, ``ETA_MAX`` 5, ``GF_M`` 10,
       ``HDR_ROWS`` 18, ``HDR_BITS`` 32, ``HDR_SEQS`` 2
     - 20,572
   * - ``crs_soft_queue``
     - ``CORR_LIMIT`` 4
     - 30,564
   * - ``crs_delay_buffer``
     - ``GF_M`` 8, ``BEAT_SYMS`` 16, ``LATENCY`` 1012 (six macros)
     - 4,865
   * - ``crs_erasure``
     - ``GF_M`` 10, ``GF_POLY`` 1033, ``PAR`` 8, ``STAGES`` 3,
       ``ITER_PER_STAGE`` 3, ``CTX_W`` 139 (t = 4)
     - 16,223
   * - ``crs_ers_queue``, ``crs_key_equation``
     - as for synthesis (full size)
     - 7,229 and 19,117
   * - ``crs_chase_lane``
     - as for synthesis (full size)
     - 16,610 (``make synth``)

The cells are those of the flow's synthesis step at these parameters, as
``make -C syn unit-<unit> LAYOUT=1`` runs it and as every layout run starts,
on the RTL of the unit's last layout run (section Layout results).
With ``LAYOUT=1`` that target maps ``crs_chase`` and ``crs_hdr_dec`` flat with
their leaves, while synthesis of the block maps the lanes and the contexts
once each and links them (section Flow settings).

``crs_chien_forney`` maps to 210,383 cells at 4 symbols a beat, the least that
interleaving allows, and to 99,190 with locators of degree 4 at most
(``T_LIMIT`` 4). Most of that is sized by the replay delay and by the codewords
in flight rather than by the locator terms: the 256-row replay ring, the 17
solver results that wait for their start row, the contexts and corrections of
16 codewords and the two inverters. Three more unit parameters size these for
layout. The ring also keeps only the lane bits of the mark indices in every
build, two at 4 symbols a beat.

.. list-table:: Size parameters of ``crs_chien_forney``
   :header-rows: 1

   * - Parameter
     - Default
     - Layout
     - Sizes
   * - ``T_LIMIT``
     - 16 (``T_MAX``)
     - 2
     - locator terms stored, stepped and evaluated, the root queue and the
       corrections kept per codeword
   * - ``REPLAY_LATENCY``
     - 168 (``HARD_LATENCY``)
     - 64
     - the replay ring (the next power of two of rows) and the waiting solver
       results (``REPLAY_LATENCY`` / ``CW_MIN_CYCLES`` + 2)
   * - ``TAGS``
     - 16
     - 8
     - the contexts, corrections and root counts by tag and the queue of ended
       codewords
   * - ``PICKS``
     - 2
     - 1
     - the roots taken from the root queue a cycle, one inverter each

At these values (``make -C syn unit-crs_chien_forney LAYOUT=1``) the replay
register, the six start stages, the evaluator banks, the four compaction
stages, the root queue, the inverter and the descriptor register stay. The
worst register path still runs from the read pointer of the ended codewords
through the emit decision (+1,225 ps, and +1,115 ps with only ``T_LIMIT`` 4),
and the worst input path from the row number of the marks into the replay ring
(+1,163 ps at the ring write, and +979 ps through the read of 256 rows). The
ring read, the waiting results, the selects by tag, the pick select and the
sums over locator terms are shorter than in the block.

A build with a shorter replay decodes a block only when the last solver result
of the block comes at most ``REPLAY_LATENCY`` − 8 cycles after its start row,
because the start values of that result reach the head 8 cycles after it. At
4 symbols a beat, with results 17 cycles after the end row and 11 cycles apart,
the layout build covers single codewords up to about 155 symbols and 2-way
blocks of codewords up to about 55 symbols, but no 4-way block, which spans at
least 44 rows. Eight tags and one root a cycle are enough for that traffic.
``dv/units/chien_forney/test_chien_forney_reduced.py`` runs the unit at the
layout parameters with 48 such blocks (``reduced_traffic``), t up to 2, split
rows, idle rows between blocks and errors up to t + 4. Its results come 17
cycles after the end row and 11 cycles apart, and the last one of every block
at least one cycle inside that limit.

Over H banks of 24 rows of 64 bits, which hold the (15,9) code over GF(2^4),
``crs_hdr_dec`` with two contexts maps to 59,367 cells on commit 638edcd, most
of it the two contexts, and to 186,261 on commit 2b7fc69, where the stages
around the contexts were sized by the package's 63 symbols, 16 sequences and
384 bits (the flow's ``synth`` step at those parameters). These stages now
follow the unit parameters. The check, ranking, permutation and result stages
handle the symbols of the widest full-length code that fits a row of
``HDR_BITS`` bits (63 symbols of 6 bits at 384 bits, 15 of 4 bits at 64 bits
and 7 of 3 bits at 32 bits), and the ranking, permutation and result keep one
ranked sequence for each of the ``HDR_CONTEXTS`` contexts. The register stages
and the cycle counts of every stage stay as in the block. The syndrome trees,
the rank lanes (one for each squaring count) and their degree arithmetic, the
symbol gathers, the winner tree and the mask are shorter or narrower. Banks of
18 rows of 32 bits hold every full-length code over GF(2^2) and GF(2^3), up to
RS(7,1) with its 18 parity bits, each bank asking for two sequences at most,
and the parity sum of a context over 18 rows has as many levels as over 24. A
bank of such a decoder must ask for no more sequences than it has contexts,
because the sequences past the last context are ranked but never searched. The
unit bench decodes these codes at the layout parameters
(``test_hdr_dec.py::test_hdr_dec[layout]``) against the model.

With one lane at 16 symbols a beat ``crs_chase`` maps to 312,491 cells. Its
solvers, its check and the scaled syndromes of its contexts are sized by 32
parity symbols, and its two queues that wait for the hard result and its four
contexts with their confidence stores do not shrink with the beat. Its layout
therefore also takes ``PAR`` 4 (t = 2), ``FIFO_DEPTH`` 2 and ``CONTEXTS`` 2,
at 4 symbols a beat and ``N_MAX`` 63. The solvers keep their stages with fewer
iterations a stage, and the check keeps its 32 links, of which only the first
four add. The error-value pipeline has one Horner step a locator term, so it
is 14 stages shorter than in the block. The worst path runs from the read
return into the row reader, and the worst path between flops is an iteration
of a lane solver, whose logic does not depend on ``PAR``. This layout covers
codewords of up to 63 symbols with t up to 2, two of them waiting for their
hard result and two failing ones in the engine at a time.

Layout runs
~~~~~~~~~~~

``make pnr`` calls ``make -C syn pnr``, which lays out the units of
``PNR_UNITS`` one after another and then prints the results table, also
written to ``build/syn/pnr_summary.txt``. ``PNR_UNITS`` holds the twelve units
of ``BLOCK_UNITS`` and ``crs_hdr_ctx``, and the table fails for a unit that
has no passing result, so ``make pnr`` fails until every unit has passed. Every
unit of the block and every separately mapped sub-module
can be run with its own target, for example ``make -C syn pnr-crs_rx_out`` or
``make -C syn pnr-crs_chase_lane``. A unit runs in its own flow variant
(``<unit>_pnr``) from synthesis to the final report and then runs
``syn/pnr_sta.tcl``. The log of a unit is ``build/syn/<unit>_pnr.log``.

``make -C syn pnr-recheck-<unit>`` runs ``syn/pnr_sta.tcl`` again on a
finished layout under the current ``syn/crs_rsfec.sdc``, which replaces every
constraint of the run, and prints the unit's row from that timing. It changes
nothing in the layout, so a layout made under earlier constraints can be
checked against the current ones.

Units run one at a time even under ``-j``, because detailed routing of a unit
of 15,000 cells peaks near 6 GB.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``syn/pnr_sta.tcl``
     - setup, hold, recovery and removal at both corners on the routed design,
       and the flow's check that every net is routed
   * - ``syn/pnr_summary.sh``
     - the layout results table

Layout settings
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``CORE_UTILIZATION``
     - 40 %
     - the die of a small unit is set by its pin count as much as by its
       cells, and a looser core leaves room for the hold buffers that every
       input and output path needs
   * - ``PNR_UTILIZATION_<unit>``
     - 25 % for ``crs_hdr_ctx`` and ``crs_hdr_dec``
     - the context has 4,258 ports, mostly H inputs, and at 40 % its die
       edge has room for only 3,804 pins. The decoder, which contains two
       contexts, is given the same value.
   * - ``DIE_AREA``, ``CORE_AREA``, ``MACRO_PLACEMENT_TCL``
     - 240 µm by 250 µm and ``syn/crs_delay_buffer_macros.tcl`` for
       ``crs_delay_buffer``
     - the macros are placed by script, see below
   * - ``PLACE_DENSITY``
     - 0.60 (platform default)
     - stated in the configuration so that a change is deliberate
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps, and 50 ps for ``crs_encoder`` (``PNR_HOLD_MARGIN_<unit>``)
     - hold is repaired in clock tree synthesis and global routing on
       estimated parasitics, and the parasitics extracted after detailed
       routing took up to 3.4 ps off the hold slack of ``crs_bm`` (first
       attempt), so the repair overfixes. On the write pins of the
       encoder's delay-line macros they took 29 ps off at BC (second
       attempt).
   * - ``NUM_CORES``
     - 3 (``PNR_CORES``)
     - the runs share the machine with other jobs
   * - router threads
     - 2 (``PNR_ROUTE_CORES``)
     - detailed routing holds most of a layout's memory, and each router
       thread keeps its own routing workers. ``syn/route_threads.tcl``
       (``PRE_DETAIL_ROUTE_TCL``) sets the thread count before the router
       starts, and every other step keeps ``NUM_CORES``.
   * - ``VERILOG_TOP_PARAMS``
     - ``PNR_PARAMS_<unit>`` when set, otherwise the synthesis parameters
     - smaller sizes for the large units (section Layout)

Macro placement of the delay buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The flow's macro placer turned nine of the ten macros of the full-size
``crs_delay_buffer`` so that their clock pins faced the top or bottom edge of
the die, and the macros then missed hold on their write pins (section Layout
results). Every pin of a ``fakeram7_256x256`` lies on one 84 µm edge, with the
clock pin at its end. ``syn/crs_delay_buffer_macros.tcl`` therefore places the
macros itself, and the macro placer finds them fixed and skips them. The two
macros of one column of an array (one per bank) share their write data and
one read multiplexer, so they stand as a pair, mirrored so that their pin
edges face each other across a 30 µm channel. The flops that write and read
a column are placed in its channel, next to the macro pins and on the same
clock tree leaves. The script finds the columns of both arrays from the macro
names. The larger half of the pairs stands in a bottom row and the rest in a
top row turned over, so every macro clock pin ends at the band between the
rows. The full size had three pairs below and two above on a die of 330 µm by
250 µm. The layout build has two pairs of the hard array below and the pair of
the confidence array above, on a die of 240 µm by 250 µm.

Sign-off checks
~~~~~~~~~~~~~~~

``syn/pnr_sta.tcl`` loads the final database with the parasitics that the flow
extracts after routing, propagates the clock and reports each of the WC and BC
corners for setup and hold. Recovery and removal are turned on here, because
the reset nets are buffered by then, and they count with setup and hold. The
input and output delays are those of the synthesis constraints, a maximum and
a minimum on every port, referenced to the unit's own flop as described in
section Constraints.

A unit passes when all of the following hold:

* the worst setup and hold slack at both corners is zero or more, and no
  endpoint fails,
* the detailed router reports no DRC violation
  (``detailedroute__route__drc_errors`` in the flow's route metrics),
* the flow's ``design_is_routed`` check finds every net routed.

``syn/pnr_summary.sh`` reads only files that the flow and ``syn/pnr_sta.tcl``
write. It fails for a unit when its summary, a corner, a check or a metric is
missing or a line does not parse, and a missing figure is never taken as
zero. ``make pnr`` fails when any unit fails or was not run.

Layout results
~~~~~~~~~~~~~~

Every figure below is from ``make -C syn pnr-<unit>`` on the RTL of the commit
in the table, with 3 threads (2 for the runs on 1016df6, the RTL with symbol
interleaving), and from the table that ``syn/pnr_summary.sh`` prints. Commit
5b2a7af is the last change of the RTL of the earlier units, the package and the
shared modules before their runs, and that RTL stayed the same until the
interleave depth entered the shared package. The runs of ``crs_rx_front``,
``crs_rx_out`` and ``crs_syndrome`` on 5b2a7af were laid out with the port
delays referenced to the clock port, before the change described in section
Constraints. Slack is from ``syn/pnr_sta.tcl`` on the routed design with
extracted parasitics. Cells after routing are the standard cells of the final
design, hold buffers and clock buffers included. Run time is the sum of the
logged flow steps on a machine shared with other builds (load 12 to 38 on 8
cores), and peak memory is the largest of any step.

.. list-table:: Results of ``make pnr`` (``make -C syn pnr-<unit>``)
   :header-rows: 1

   * - Unit
     - Parameters
     - RTL commit
     - Cells after synthesis
     - Cells after routing
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - DRC
     - Routed
     - Run time (min)
     - Peak memory (GB)
     - Ports timed against
   * - ``crs_rx_front``
     - ``BEAT_SYMS`` 16
     - 1016df6
     - 10,935
     - 18,293
     - +960 / +1,308
     - +54 / +14
     - 0
     - yes
     - 160
     - 4.8
     - own flop
   * - ``crs_syndrome`` (first attempt on 1016df6, stopped before detailed
       routing)
     - ``BEAT_SYMS`` 4
     - 1016df6
     - 58,129
     - not reached
     - +546 after global routing, estimated
     - +20.1 after global routing, estimated
     - not reached
     - no
     - 108 to the end of global routing
     - 1.6
     - own flop
   * - ``crs_rx_front``
     - ``BEAT_SYMS`` 16
     - 5b2a7af
     - 10,839
     - 14,949
     - +1,234 / +1,468
     - +28 / +23
     - 0
     - yes
     - 104
     - 5.8
     - clock port
   * - ``crs_delay_buffer``
     - full size (``BEAT_SYMS`` 48, ``LATENCY`` 1012), 10 macros
     - 5b2a7af
     - 14,111
     - not reached
     - not reached
     - −150 at the stop in clock tree synthesis
     - not reached
     - no
     - 13
     - 0.9
     - own flop
   * - ``crs_rx_out``
     - ``BEAT_SYMS`` 4
     - 5b2a7af
     - 12,276
     - 14,631
     - +1,041 / +1,451
     - +23 / +22
     - 0
     - yes
     - 99
     - 5.0
     - clock port
   * - ``crs_syndrome``
     - ``BEAT_SYMS`` 4
     - 5b2a7af
     - 23,905
     - 24,529
     - +1,065 / +1,431
     - +52 / +33
     - 0
     - yes
     - 103
     - 7.6
     - clock port
   * - ``crs_bm`` (first attempt)
     - ``PAR`` 8, ``ITER_PER_STAGE`` 4
     - 5b2a7af
     - 30,797
     - 31,149
     - +807 / +1,275
     - +92 / −3
     - 0
     - yes
     - 53
     - 8.6
     - own flop
   * - ``crs_bm`` (second attempt)
     - ``PAR`` 8, ``ITER_PER_STAGE`` 4
     - 5b2a7af
     - 30,797
     - 31,636
     - +782 / +1,280
     - +90 / +11
     - 0
     - yes
     - 42
     - 8.6
     - own flop
   * - ``crs_delay_buffer`` (macros placed by script, first attempt)
     - full size, 10 macros
     - 1ff2cf2
     - 14,111
     - not reached
     - not reached (no setup violation through global routing)
     - +7.7 after clock tree synthesis, +20 after global routing, both estimated
     - not reached
     - no, detailed routing restarted
     - 80 to global routing, 50 of stopped routing
     - 11.2 (stopped routing)
     - own flop
   * - ``crs_hdr_ctx``
     - ``BITS`` 160
     - 5ceca4d
     - 30,955
     - not reached
     - not reached (+310 estimated after global placement)
     - not reached
     - not reached
     - no
     - 82 to the end of placement
     - 0.9
     - own flop
   * - ``crs_rx_out``
     - ``BEAT_SYMS`` 4, ``CORR_LIMIT`` 4
     - 26b1362
     - 20,713
     - 22,646
     - +600 / +1,170
     - +58 / +12
     - 0
     - yes
     - 147
     - 7.0
     - own flop
   * - ``crs_syndrome`` (second attempt)
     - ``BEAT_SYMS`` 4, ``PAR`` 8, ``OUT_GAP`` 11
     - a60eada
     - 19,366
     - 20,278
     - +668 / +1,207
     - +69 / +15
     - 0
     - yes
     - 82
     - 6.3
     - own flop
   * - ``crs_delay_buffer`` (macros placed by script, second attempt)
     - full size, 10 macros
     - a60eada
     - 14,111
     - not reached
     - not reached (+606 after global routing, estimated)
     - +1.0 after clock tree synthesis, +20.0 after global routing, both
       estimated
     - not reached
     - no, detailed routing stopped by the out-of-memory killer
     - 56 to global routing, 39 of stopped routing
     - 10.0 (stopped routing)
     - own flop
   * - ``crs_bm`` (third run, 61-bit context)
     - ``PAR`` 8, ``ITER_PER_STAGE`` 4
     - a60eada
     - 30,786
     - not reached
     - not reached
     - not reached
     - not reached
     - no, detailed routing stopped by the out-of-memory killer
     - 146 in all
     - 8.9 (stopped routing)
     - own flop
   * - ``crs_encoder`` (first attempt, stopped)
     - ``BEAT_SYMS`` 8, ``PAR`` 4
     - 612a56b
     - 27,427
     - not reached
     - not reached (+668 after global routing, estimated)
     - +20.6 after clock tree synthesis, +20.1 after global routing, both
       estimated
     - not reached
     - no, stopped in detailed routing for time
     - 70 to global routing, 27 of stopped routing
     - 6.6 (stopped routing)
     - own flop
   * - ``crs_lrs_select``
     - ``BEAT_SYMS`` 16, ``ETA_MAX`` 2, ``SLOTS`` 2
     - 64323d0
     - 31,945
     - 31,927
     - +589 / +1,125
     - +65 / +16
     - 0
     - yes
     - 78, detailed routing restarted once from global routing
     - 11.2
     - own flop
   * - ``crs_encoder`` (second attempt)
     - ``BEAT_SYMS`` 8, ``PAR`` 4
     - 64323d0
     - 27,427
     - 28,698
     - +719 / +1,234
     - +12 / −9.4, 104 endpoints at BC
     - 0
     - yes
     - 46
     - 9.1
     - own flop
   * - ``crs_chase``
     - ``BEAT_SYMS`` 4, ``N_MAX`` 63, ``ETA_MAX`` 1, ``LANES`` 1, ``PAR`` 4,
       ``FIFO_DEPTH`` 2, ``CONTEXTS`` 2
     - f3898a9
     - 34,031
     - 35,277
     - +870 / +1,358
     - +50 / +16
     - 0
     - yes
     - 55
     - 9.6
     - own flop
   * - ``crs_chien_forney``
     - ``BEAT_SYMS`` 4, ``T_LIMIT`` 2, ``REPLAY_LATENCY`` 64, ``TAGS`` 8,
       ``PICKS`` 1
     - d436cb5
     - 35,887
     - 36,975
     - +721 / +1,240
     - +59 / +17
     - 0
     - yes
     - 69
     - 10.8
     - own flop
   * - ``crs_soft_queue`` (first attempt, stopped)
     - ``CORR_LIMIT`` 4
     - 64323d0
     - 30,564
     - not reached
     - not reached
     - not reached
     - not reached
     - no, stopped in detailed routing to keep one routing at a time
     - about 45, 17 of them in detailed routing
     - 11.2 (stopped routing)
     - own flop
   * - ``crs_hdr_ctx`` (80 bits a row, detailed routing started three times)
     - ``BITS`` 80
     - 7075dfc
     - 21,153
     - not reached (23,842 after global routing)
     - not reached (+147 after global routing, estimated)
     - +20.2 after global routing, estimated
     - not reached (926 violations in the second optimization iteration of
       the third start)
     - no, detailed routing stopped three times, twice to keep memory for
       ``crs_bm`` and once for time
     - 23 to global routing, then 34, 34 and 61 of stopped routing
     - 8.0 (stopped routing)
     - own flop
   * - ``crs_bm`` (61-bit context, 2 threads)
     - ``PAR`` 8, ``ITER_PER_STAGE`` 4
     - b8d6aca
     - 25,854
     - 26,350
     - +841 / +1,399
     - +99 / +14
     - 0
     - yes
     - 171
     - 7.1
     - own flop
   * - ``crs_encoder`` (third attempt, hold margin 50 ps)
     - ``BEAT_SYMS`` 8, ``PAR`` 4
     - 44522b6
     - 27,427
     - not reached (29,536 after global routing)
     - not reached (+667 after global routing, estimated)
     - +49.3 after global routing, estimated
     - not reached
     - no, detailed routing resumed from global routing and stopped twice when the machine's free memory fell below 1.2 GB
     - 32 to global routing, then 60 of stopped routing
     - 1.0 to global routing
     - own flop
   * - ``crs_delay_buffer`` (small build's beat, six macros placed by script)
     - ``GF_M`` 8, ``BEAT_SYMS`` 16
     - 44522b6
     - 4,865
     - routed (16,782 after global routing)
     - +948 / +1,305
     - −4.8 / −20, 4 endpoints at WC and 55 at BC, all pins of the delay-line macros
     - 0
     - yes, detailed routing and sign-off resumed from global routing
     - 20 to global routing, then 78
     - 10.3
     - own flop
   * - ``crs_delay_buffer`` (small build's beat, six macros placed by script, hold margin 50 ps)
     - ``GF_M`` 8, ``BEAT_SYMS`` 16
     - 946e365
     - 4,865
     - 18,633
     - +838 / +1,253
     - +38 / +12
     - 0
     - yes
     - 32
     - 10.3
     - own flop
   * - ``crs_hdr_dec`` (first attempt)
     - ``GF_M`` 10, ``BEAT_SYMS`` 48, ``HDR_CONTEXTS`` 2, ``HDR_ROWS`` 18, ``HDR_BITS`` 32
     - 30fb887
     - 33,586
     - not reached
     - not reached (+279 estimated after global routing)
     - +20.8 estimated after global routing
     - not reached (1,595 violations in the second optimization iteration)
     - no, detailed routing stopped by the out-of-memory killer
     - 18 to global routing, then 51 of stopped routing
     - 12.4 (stopped routing)
     - own flop
   * - ``crs_regs`` (first attempt, not finished)
     - ``BEAT_SYMS`` 48, ``N_MAX`` 1023, ``ETA_MAX`` 5, ``GF_M`` 10, ``HDR_ROWS`` 24, ``HDR_BITS`` 64, ``HDR_SEQS`` 2
     - 30fb887
     - 31,518
     - not reached
     - not reached (+0.7 estimated after global routing)
     - no violation after global routing (estimated)
     - not reached (1,038 violations after the second optimization iteration)
     - no, detailed routing still running when the work was landed
     - 16 to global routing, then more than 70 of routing
     - 11.9 (routing)
     - own flop
   * - ``crs_syndrome`` (third attempt, 67-bit context)
     - ``BEAT_SYMS`` 4, ``PAR`` 8, ``CTX_W`` 67, ``OUT_GAP`` 11
     - 7842aff
     - 19,571
     - 20,538
     - +657 / +1,218
     - +61 / +10
     - 0
     - yes
     - 49
     - 6.0
     - own flop
   * - ``crs_chase``
     - ``BEAT_SYMS`` 4, ``N_MAX`` 63, ``ETA_MAX`` 1, ``LANES`` 1, ``PAR`` 4,
       ``FIFO_DEPTH`` 2, ``CONTEXTS`` 2
     - 7842aff
     - 45,917
     - 47,251
     - +766 / +1,274
     - +51 / +11
     - 0
     - yes
     - 89
     - 12.6
     - own flop
   * - ``crs_chase`` (winner solved as the previous walk ends)
     - ``BEAT_SYMS`` 4, ``N_MAX`` 63, ``ETA_MAX`` 1, ``LANES`` 1, ``PAR`` 4,
       ``FIFO_DEPTH`` 2, ``CONTEXTS`` 2
     - 7c2a29e
     - 46,088
     - 47,437
     - +721 / +1,267
     - +52 / +14
     - 0
     - yes
     - 77
     - 12.8
     - own flop
   * - ``crs_regs`` (second attempt)
     - ``BEAT_SYMS`` 48, ``N_MAX`` 1023, ``ETA_MAX`` 5, ``GF_M`` 10, ``HDR_ROWS`` 18, ``HDR_BITS`` 32, ``HDR_SEQS`` 2
     - 7842aff
     - 20,572
     - 30,539
     - +69 / +686
     - +59 / +6
     - 0
     - yes
     - 65
     - 7.2
     - own flop
   * - ``crs_ers_queue``
     - full size
     - 7842aff
     - 7,229
     - 11,368
     - +982 / +1,335
     - +66 / +13
     - 0
     - yes
     - 16
     - 3.2
     - own flop
   * - ``crs_erasure``
     - ``PAR`` 8, ``STAGES`` 3, ``ITER_PER_STAGE`` 3, ``CTX_W`` 139
     - 7842aff
     - 16,223
     - 18,946
     - +810 / +1,273
     - +87 / +10
     - 0
     - yes
     - 23
     - 5.4
     - own flop
   * - ``crs_rx_front``
     - ``BEAT_SYMS`` 16
     - 7842aff
     - 28,500
     - 37,329
     - +891 / +1,082
     - +58 / +11
     - 0
     - yes
     - 61
     - 9.9
     - own flop
   * - ``crs_bm``
     - ``PAR`` 8, ``ITER_PER_STAGE`` 4, ``CTX_W`` 61
     - 7842aff
     - 26,542
     - 26,916
     - +810 / +1,251
     - +88 / +14
     - 0
     - yes
     - 33
     - 7.3
     - own flop
   * - ``crs_delay_buffer``
     - ``GF_M`` 8, ``BEAT_SYMS`` 16, six macros placed by script, hold margin 50 ps
     - 7842aff
     - 4,901
     - 18,357
     - +698 / +1,196
     - +55 / +19
     - 0
     - yes
     - 29
     - 9.5
     - own flop
   * - ``crs_key_equation``
     - full size
     - 7842aff
     - 19,117
     - 26,442
     - +876 / +1,241
     - +84 / +16
     - 0
     - yes
     - 39
     - 6.8
     - own flop
   * - ``crs_hdr_dec`` (second attempt, one context)
     - ``GF_M`` 10, ``BEAT_SYMS`` 48, ``HDR_CONTEXTS`` 1, ``HDR_ROWS`` 18, ``HDR_BITS`` 32
     - 7842aff
     - 22,949
     - 25,266
     - +297 / +1,069
     - +65 / +10
     - 0
     - yes
     - 52
     - 7.8
     - own flop

The runs on commit 7842aff are the first with the clear-to-Q arcs timed
(section Constraints). Their setup figures are from ``make -C syn
pnr-recheck-<unit>`` under the current constraints. The sign-off at the end of
each run still timed the paths from the unit's ``rst_n`` port through the
clear arcs, which are now false paths, and its worst setup paths were of that
kind: +235 ps for ``crs_syndrome`` and −58 ps on 19 endpoints for
``crs_chase`` at WC. Hold is the same in both timings. The second run of
``crs_chase``, on 7c2a29e, lays out the current winner stage, whose solve
starts as soon as the previous walk ends, and its own sign-off used the
current constraints. The runs of
``crs_regs``, ``crs_ers_queue``, ``crs_erasure``, ``crs_key_equation`` and
``crs_hdr_dec`` started with the current constraints. The worst setup path of ``crs_hdr_dec``
lies inside its Fano context, from ``prev_q`` to the threshold ``thr_q``
(+297 ps at WC). The
worst setup path of ``crs_regs`` runs from the pending counter increment
(``cnt_inc_q``) through the add of a counter read to ``apb_prdata`` (+69 ps at
WC), and its worst hold path from a counter to ``apb_prdata`` at BC (+6 ps). The layouts of every
earlier row were signed off without the clear-to-Q arcs, and their databases
are not kept, so they have not been timed again. At the same parameters the
Chase engine maps to 45,917 cells on its current RTL against 34,031 on
f3898a9, before errors-and-erasures decoding.

The delay buffer's second run with its macros placed by script repairs hold
to 50 ps before routing, as the encoder's third attempt does, and passes at
both corners. Its RTL has gained the marker-error bit of the row sideband
since (one flop in a 32-bit slot of unchanged width), and it has not been
laid out again on that RTL.

The second attempt of ``crs_encoder`` fails hold at the BC corner on 104
endpoints, every one a write-data pin (``wd_in``) of the delay-line macros of
``u_insert``. The paths run from the flops of the write pipeline through one
hold buffer into the macro, whose clock pin the tree reaches about 27 ps later
than the flops, against a library hold time of 50 ps, and end 9.4 ps short.
This is the failure of the delay buffer's macros in a smaller form, and it is
the unit's second attempt, so it is listed as a miss. ``crs_lrs_select`` ran
its detailed routing twice from the same global routing result, because the
first run was stopped at 10.2 GB while a second layout routed beside it.

The parameters not listed are those of the large build (``GF_M`` 10,
``N_MAX`` 1023 and the defaults). The runs of ``crs_rx_front``, ``crs_rx_out``,
``crs_syndrome``, ``crs_lrs_select``, ``crs_chien_forney`` and ``crs_chase``
have no failing
endpoint in setup, hold, recovery or removal at either corner under the
constraints that they were laid out with.
The second attempt of ``crs_bm`` has none under the current constraints, and
its first attempt failed hold at BC on 51 endpoints, described below.

The worst setup path of ``crs_rx_front`` runs from ``accept_s2`` to
``conf_s3[24]`` at the WC corner. Its worst hold path runs from
``s_axis_rx_tvalid`` to ``level_s1`` at the WC corner and from ``marks_s3`` to
``front_rx_marks_q`` at the BC corner. Its first attempt was stopped in
detailed routing by the machine's out-of-memory killer (at 4.6 GB, while other
jobs held most of the 24 GB), and the route step was restarted from the
global routing result of that attempt.

With the flow's macro placement ``crs_delay_buffer`` stopped in clock tree
synthesis on hold in both of its attempts, and the table gives the second. Its
ten macros then set a die of 275 µm by 275 µm.

The first attempt timed the ports against the clock port. The clock tree
reached the flops at about 670 ps and the macros at about 720 ps (WC), so
every input written straight into a macro or a flop missed hold by about the
insertion delay. Before repair 2,859 endpoints failed, with a worst slack of
−730 ps, nearly all of them ``wd_in`` pins of the macros. The repair stopped
at the flow's buffer limit after 4,638 hold buffers at −605 ps, and the step
ended with an error. Spacing the macro clock buffers closer
(``CTS_BUF_DISTANCE`` 40 µm, tried on the placed design) made the worst hold
slack worse (−756 ps).

The second attempt timed the ports against the unit's first flop
(``chase_read_s1``). Before repair 2,010 endpoints failed hold, with a worst
slack of −176 ps at a ``wd_in`` pin of ``u_conf_ram``, and the repair again
stopped at the buffer limit, after 4,634 hold buffers at −150 ps. The failing
paths end at the write pins of the macros and start at inputs and at the
unit's own flops alike, as a rebuild of the clock tree on the placed design of
the run showed, so they come from the clock tree and not from the port
constraints. Registered outputs also need hold buffers at BC, as in
``crs_syndrome``. Clock tree synthesis gives the ten macros a tree of their
own, two levels deep with an average wire of 476 µm from the last buffer to a
macro clock pin, while the flops get five to six levels with 163 leaf buffers
and an average sink wire of 187 µm. The macro placer puts the ten macros along
the edges of the die and turns them so that the clock pins of nine of them lie
on the top or the bottom edge of the die. Over wires that long the macros see
the clock at widely different times, and those that see it later than the
flops that write them miss the 50 ps hold time of their write pins.

The macros were then placed by script (section Macro placement of the delay
buffer), as a new approach with two attempts of its own. In its first
attempt clock tree synthesis gave the ten macro clock pins a tree of their
own again, now with an average sink wire of 342 µm against 191 µm for the
2,643 flops, and found no setup violation. Before repair 867 endpoints failed
hold, worst −62 ps, and every one of the worst was a registered output
(``delay_out_hard_q``, ``delay_chase_rd_conf_q``, ``delay_chase_rd_side_q``),
as in ``crs_syndrome``, and no longer a macro write pin. 433 hold buffers
brought the worst hold slack to +7.7 ps. Global routing finished without
overflow, and on its parasitics hold repair placed 932 more buffers to reach
the 20 ps margin, the worst path before it ending at a write pin of
``u_hard_ram.g_bank[0].g_column[1]`` (−10.4 ps). Detailed routing was stopped
by the machine's out-of-memory killer in its first iteration, at 11.2 GB while
other jobs held most of the 24 GB, and the route step was restarted from the
global routing result of the same attempt with 2 threads. That restart was
stopped unfinished, so the attempt has no routed figure.

The second attempt with the same placement script ran on the interleaving
RTL, whose delay buffer is unchanged. Clock tree synthesis again found no
setup violation, and 376 hold buffers brought 761 failing endpoints to
+1.0 ps. On the parasitics of global routing 980 more buffers brought 677
endpoints to the 20 ps margin, with +606 ps of setup slack. Detailed routing
was stopped by the out-of-memory killer in its first iteration, at 10.0 GB,
while the detailed routing of ``crs_bm`` held 8.9 GB. Both attempts of the
scripted placement thus ended in detailed routing for lack of memory, and the
unit is listed as a miss with these figures. A restart of the route step
from the same global routing result, with 4 threads beside one other layout,
held 13.9 GB at 90 % of its first iteration (2,177 violations) and had not
finished when these results were written.

``crs_rx_out`` passes on the interleaving RTL with four corrections a
descriptor. Its worst setup path runs from the input
``queue_out_fetch_valid_q`` to ``new_fix_s5[142]`` at the WC corner
(+600 ps), the fetch and correction select path that it also had in
synthesis. Recovery has at least +1,407 ps, from ``rst_n``.

``crs_syndrome`` passes on its second attempt, at t = 4 and with the output
gap of the block. Its worst setup path runs from the input ``in_eop_idx[0]``
to ``shift_s1[10]`` at the WC corner (+668 ps), and recovery has at least
+1,546 ps, from ``rst_n``. Its first attempt on the interleaving RTL, at
t = 16, had been stopped before detailed routing.

``crs_bm`` was laid out a third time, with the 61-bit context of the
interleaving RTL, and its detailed routing was stopped by the out-of-memory
killer at 8.9 GB, so its passing layout is the second attempt with the
57-bit context. ``crs_encoder`` at ``PAR`` 4 passed clock tree synthesis and
global routing without a setup violation (+668 ps estimated) and with hold
repaired to the 20 ps margin (612 buffers in all), and was stopped in its
first detailed routing iteration so that the two other running layouts could
finish in the memory left.

``crs_hdr_ctx`` at 160 bits a row maps to 30,955 cells. Its first start
stopped after a minute in pin placement, because at 40 % utilization the die
edge held 3,804 pin positions for its 4,258 ports, and the layout utilization
of the unit was set to 25 % (``PNR_UTILIZATION_crs_hdr_ctx``). The second
attempt placed the design, with an estimated worst setup slack of +310 ps
after timing-driven global placement, and was in clock tree synthesis when the
delay buffer's detailed routing was stopped by the out-of-memory killer. It
was then held so that only one layout ran, and stopped when it could no
longer finish in the time left. Both starts count as its two attempts, so
it has no routed figure and is listed as a miss.

The runs on commits 7075dfc and 44522b6 ran the detailed router on 2 threads
(``PNR_ROUTE_CORES``) and every other step on 3. Each ran from its own copy
of its commit, with the steps of ``make -C syn pnr-<unit>`` taken in two
parts: the flow's targets up to global routing, and then ``finish`` and
``syn/pnr_sta.tcl``, so that detailed routing could wait for memory. They
shared the machine with ``make synth``, the detailed routing of ``crs_bm``
(commit b8d6aca, 2 threads for every step) and test builds, at a load of 14 to
24 on 8 cores.

Two threads did not bring detailed routing far below the earlier figures. The
first iteration of ``crs_bm`` peaked at 6.9 GB and its first optimization
iteration held 7.4 GB, against 8.6 to 8.9 GB for its runs on 3 threads, and
``crs_hdr_ctx`` held 6.9 GB with 21,153 cells. The memory grew with the share
of the die that the first iteration had routed (``crs_hdr_ctx``: 2.7 GB at
10 %, 5.6 GB at 30 %, 6.8 GB at 80 %), not with the threads. Two routings of
this size beside the other jobs left less than 1.5 GB of the 24 GB, so only
one ran at a time and the later units waited at global routing. The first
iteration of ``crs_bm`` took 40 minutes on 2 threads and its first
optimization iteration more than an hour, at the load given above.

``crs_hdr_ctx`` at 80 bits a row maps to 21,153 cells, and at 25 %
utilization its 2,258 ports were placed without trouble. Clock tree synthesis
placed 258 hold buffers and global routing 102 more, and global routing ended
at +147 ps setup and +20.2 ps hold, both estimated, with the worst setup path
from ``pending_q[2]`` to ``leaf_parity_q[12]``. Detailed routing was started
three times from that global routing result. The first start was stopped at
90 % of its first iteration (28 minutes, 3,918 violations, 6.9 GB), because
the routing of ``crs_bm`` beside it grew by 0.4 GB a minute and the machine
had 1.5 GB left. The second was stopped at 70 % of its first iteration, when
less than 1.2 GB was left. The third ran alone after ``crs_bm`` had finished
routing. Its first iteration ended with 7,339 violations after 23 minutes,
the first optimization iteration brought them to 980, and it was stopped for
time at 40 % of the second optimization iteration (926 violations, 61 minutes,
8.0 GB peak). The unit therefore has no routed figure.

``crs_bm`` passes on commit b8d6aca, with the 61-bit context and the error
evaluator sized by the parity count. It ran with 2 threads in every step,
including detailed routing, which took 128 minutes. Its cells after synthesis
(25,854) are fewer than in its earlier runs, because the evaluator now keeps t
coefficients.

``crs_encoder`` was laid out a third time with a hold margin of 50 ps
(``PNR_HOLD_MARGIN_crs_encoder``), for the 29 ps that the write pins of its
delay-line macros lost between global routing and the routed design in the
second attempt. Clock tree synthesis placed 475 hold buffers and global
routing 594 more (612 in all in the second attempt), and global routing ended
at +667 ps setup and +49.3 ps hold, both estimated, with 29,536 cells. Its
detailed routing was not started, because one routing at a time fit in memory
and ``crs_hdr_ctx`` came first, so whether the margin holds on the routed
design is not known. Registering the macro inputs beside the macros, the
alternative in the RTL, was not tried.

``crs_delay_buffer`` at the beat of the small build maps to 4,865 cells and
six macros. The placement script put the two pairs of the hard array in the
bottom row and the pair of the confidence array above them. Clock tree
synthesis placed 1,142 hold buffers and ended at +20.0 ps hold and +933 ps
setup. On the parasitics of global routing 608 endpoints failed hold again,
the worst a write pin of ``u_hard_ram.g_bank[0].g_column[0]`` at −65 ps, and
1,260 more buffers brought them to +19.3 ps, with +854 ps setup and 16,782
cells. The macro write pins thus lose tens of ps of hold between the estimates
after placement and after global routing, as in the encoder. Its detailed
routing was not started in the time. The full-size unit held 10 to 14 GB in
detailed routing with 14,111 cells, more than units of twice as many cells, so
this one was not started beside another routing.

``crs_rx_out`` passes. Its core is 4,319 µm² at 44 % utilization, and clock
tree synthesis closed 906 endpoints short of hold, nearly all behind inputs,
with 1,224 hold buffers. The worst setup path runs from ``exists_s4`` to
``hdr_mask_s5[0]`` at the WC corner. The worst hold path at the WC corner
runs from the input ``queue_out_fetch_desc_q[311]`` to ``cur_desc_q[311]``
(+23 ps), and at the BC corner from ``row_s1[26]`` to ``row_s2[26]``
(+22 ps). Recovery has at least +1,644 ps and removal at least +32 ps, both
from the reset inputs. The first detailed routing was stopped by accident in
its second iteration, after about an hour, and the route step was restarted
from the global routing result of the same run. The run time in the table
leaves out the stopped step.

The worst setup path of ``crs_syndrome`` runs from ``short_cw_s2``
to ``acc_s3[308]`` at the WC corner (+1,065 ps). Its worst hold paths run from
``in_valid`` to ``valid_s1`` at WC (+52 ps) and from ``start_s1`` to
``start_s2`` at BC (+33 ps). Its core is 8,742 µm² at 41 % utilization, and
clock tree synthesis placed 465 hold buffers. Recovery has at least +1,633 ps
and removal at least +69 ps, both from ``rst_n``.

.. list-table:: Finished layouts timed again under the current constraints
   (``make -C syn pnr-recheck-<unit>``)
   :header-rows: 1

   * - Unit
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Failing endpoints
   * - ``crs_syndrome``
     - +903 / +1,315
     - +13 / −48
     - 378, hold at BC, every one a registered output
   * - ``crs_rx_front``, ``crs_rx_out``
     - not timed again
     - not timed again
     - their routed databases are not available

Referenced to one of the unit's flops, an output must change no earlier than
104 ps after that flop's clock edge. A registered output of ``crs_syndrome``
reaches its port about 59 ps after the edge at BC (clock to output 47 ps and
the output buffer 12 ps), so 378 outputs miss by up to 48 ps and need hold
buffers that the run under the clock port did not place. The input paths move
the other way. The worst setup path is now an input (``in_sop_idx[1]`` to
``ctx_s1[5]``, +903 ps at WC), and the input hold buffers placed under the
clock port are more than needed (data inputs +160 ps and more at BC). The
reference flop of ``crs_syndrome`` (``acc_s3[0]``) sees the clock 181 to
194 ps after the port at WC and 109 to 116 ps at BC. ``crs_syndrome``
therefore passes only under the earlier constraint and must be laid out again
to pass under the current one.

``crs_bm`` was the first unit laid out with the ports timed against its own
flop (``g_stage[0].busy``). Its only size parameter, ``PAR``, is the code
limit 2t, so its layout corrects at most 4 errors. The three stages and the
iteration path are kept. On the RTL of these runs the Omega evaluator took four
products a cycle instead of two, so its path was longer than in the block. It
now keeps t coefficients and takes one product a cycle at ``PAR`` 8. The first
attempt routed with no DRC violation and met setup at both corners, with the
worst path from ``g_stage[0].state[218]`` to ``g_stage[0].state[247]`` at WC
(+807 ps). It missed hold at BC on 51 endpoints by up to 3.4 ps, and the five
worst of them are registered outputs (``out_lambda_q[9]`` the worst). Clock
tree synthesis placed 501 hold buffers and global routing one more, each
repair stopping at zero slack on estimated parasitics, and the parasitics
extracted after detailed routing took the last few ps off these paths. The
second attempt therefore ran with a hold margin of 20 ps
(``HOLD_SLACK_MARGIN``, section Layout settings) and passes. Clock tree
synthesis placed 507 hold buffers and global routing three more, and the worst
hold path at BC runs from ``out_ctx_q[21]`` to its output (+11 ps). The worst
setup path is the same as in the first attempt (+782 ps at WC). The core is
9,717 µm² at 41 % utilization. Recovery has at least +1,599 ps and removal at
least +87 ps, both from ``rst_n``.

.. list-table:: Units not laid out on the current RTL
   :header-rows: 1

   * - Unit
     - Reason
   * - ``crs_regs``
     - its RTL is being changed (a read-only register and rules for the H
       banks), so it has not been laid out
   * - ``crs_soft_queue``
     - started once on 64323d0 and stopped in detailed routing, and not run
       on the current RTL, for lack of time and memory
   * - ``crs_hdr_dec``
     - not run, for lack of time and memory. After synthesis at its layout
       parameters the worst setup slack is +755 ps at WC, inside a context, and
       over banks of 24 rows of 64 bits it is +574 ps (the flow's ``synth``
       step and ``syn/sta.tcl`` at ``PNR_PARAMS_crs_hdr_dec`` on commit
       638edcd)

Gate-level checks
-----------------

The gate-level checks run on a reduced build of ``crs_rsfec_top``. The
netlist of the small build (2,112,931 cells) needed more than 13 GB in
Verilator and 15 GB in Icarus before the first simulated cycle (section Small
netlist runs), so the reduced build takes less of every part whose size does not
follow from the field alone: the beat, the code limit, the codeword length,
the interleave depth, the Chase lanes and queue, the replay of the root
search and the header contexts and banks. Every one of these is a top-level
parameter whose default is the shipped value, so the shipped RTL and its
tests do not change. The size limits of the interface specification (section
Size limits) make the register block refuse every profile and H bank that the
reduced build cannot decode.

.. list-table:: Reduced build
   :header-rows: 1

   * - Parameter
     - Small build
     - Reduced build
   * - ``GF_M``, ``GF_POLY``, ``FCR``
     - 8, 285, 1
     - the same
   * - ``BEAT_SYMS``
     - 16
     - 4
   * - ``N_MAX``, ``RESET_N``, ``RESET_K``, ``RESET_TAG``
     - 255, 255, 223, 0
     - 63, 63, 55, 0
   * - ``ETA_MAX``
     - 4
     - 1
   * - ``T_LIMIT``
     - 16
     - 4
   * - ``ILV_LIMIT``
     - 4
     - 1
   * - ``CHASE_LANES``
     - 8
     - 1
   * - ``CHASE_QUEUE_DEPTH``, ``CHASE_CONTEXTS``
     - 32, 4
     - 16, 4
   * - ``CHIEN_REPLAY``, ``CHIEN_TAGS``, ``CHIEN_PICKS``
     - 168, 16, 2
     - 64, 8, 1
   * - ``HDR_CONTEXTS``
     - 16
     - 1
   * - ``HDR_ROWS``, ``HDR_BITS`` (H bank size)
     - 24, 384
     - 24, 64

The top derives the unit sizes from these. ``T_LIMIT`` sets ``PAR`` = 2t of
``crs_syndrome``, ``crs_bm``, ``crs_chase`` and ``crs_encoder`` and
``T_LIMIT`` of ``crs_chien_forney``. ``crs_bm`` runs its 2t iterations in as
few stages of at most ``CW_MIN_CYCLES`` iterations as they fit, which is one
stage of 8 at t = 4 and three of 11 at t = 16, and its error evaluator keeps t
coefficients. Below t = 16 a stored word keeps t + ``ETA_MAX`` corrections
(``CORR_LIMIT`` of ``crs_soft_queue`` and ``crs_rx_out``), which is the most a
rescue changes, or more when a header mask of ``HDR_BITS`` bits needs them.
The reduced build keeps 5, whose 100 bits also hold a mask of 64 bits.
``ILV_LIMIT`` sets the lists of ``crs_lrs_select`` (``SLOTS``), and
``HDR_CONTEXTS`` the sequences that a bank accepts (``HDR_SEQS`` of
``crs_regs``). The other parameters pass straight to their units:
``CHASE_LANES``, ``CHASE_QUEUE_DEPTH`` and ``CHASE_CONTEXTS`` to ``LANES``,
``FIFO_DEPTH`` and ``CONTEXTS`` of ``crs_chase``, and ``CHIEN_REPLAY``,
``CHIEN_TAGS`` and ``CHIEN_PICKS`` to ``REPLAY_LATENCY``, ``TAGS`` and
``PICKS`` of ``crs_chien_forney``.

The remaining parameters follow from the traffic that the reduced build
accepts. One Chase lane is enough only when every pattern has a lane of its
own, which holds for ``ETA_MAX`` 1, and ``crs_chase_lanes`` stops elaboration
otherwise. H rows of 64 bits still hold the (15,9) header code over GF(2^4)
(60 bits, 24 parity rows), and a bank of the reduced build maps only the first
two words of each row.

The replay, tags and picks of the root search and the queue and contexts of
the Chase engine must serve every profile that the register block accepts.
Elaboration checks each relation in the table below and stops with a message
that names it, in ``crs_chien_forney`` for the picks and in ``crs_rsfec_top``
for the others, because they need the limits. The formulas use three bounds,
with W = ``BEAT_SYMS``:

* B, the rows from the start row to the end row of the longest block,
  ⌈min(``ILV_LIMIT``·``N_MAX``, 64·W)/W⌉ + ``CW_GAP_MAX``. A block that
  starts past lane 0 ends at most ⌈I·n/W⌉ rows after its start row without
  idle cycles.
* R, the last solver result of a block after its end row,
  ``SYN_LATENCY`` + 11·(``ILV_LIMIT`` − 1) plus the latency of ``crs_bm``
  (13 cycles at t = 4 and 42 at t = 16). The syndrome sets leave 11 cycles
  apart, so the sets of a block can follow those of a deeper block and lag its
  end row by the largest depth.
* Q, the cycles from the replay of a block's end row to the queue write of its
  last codeword, at most
  ``GF_M`` + 8 + ⌈``ILV_LIMIT``·``T_LIMIT``/``CHIEN_PICKS``⌉ + 2·``ILV_LIMIT``:
  the row stages and the root queue, the roots of up to
  ``ILV_LIMIT`` codewords ahead, the inverter and the landing, and one write
  every other cycle.

.. list-table:: Size relations checked at elaboration (needed, then given)
   :header-rows: 1

   * - Relation
     - Formula
     - Large
     - Small
     - Reduced
   * - replay of the root search
     - B + R + 8 ≤ ``CHIEN_REPLAY``
     - 161, 168
     - 161, 168
     - 51, 64
   * - codewords in flight
     - 2·``ILV_LIMIT`` + ⌊(Q − 1)/11⌋ ≤ ``CHIEN_TAGS``
     - 13, 16
     - 13, 16
     - 3, 8
   * - root picks
     - ``T_LIMIT`` ≤ 11·``CHIEN_PICKS``
     - 16, 22
     - 16, 22
     - 4, 11
   * - Chase queue
     - ``ILV_LIMIT`` + ⌊(``CHIEN_REPLAY`` + Q − ``SYN_LATENCY`` − 1)/11⌋ ≤
       ``CHASE_QUEUE_DEPTH``
     - 23, 32
     - 23, 32
     - 8, 16
   * - Chase contexts
     - 4 ≤ ``CHASE_CONTEXTS``
     - 4, 4
     - 4, 4
     - 4, 4

The start values of a block's last solver result reach the head of the root
search 8 cycles after it, and they must be there when the start row is
replayed. A codeword holds its tag from that replay to its queue write. Blocks
end at least 11·I cycles apart, because n is at least 11·W, so at a block's
start the tags are held by the block itself and by the blocks that ended
within the last Q − 1 cycles, at most ``ILV_LIMIT`` + ⌊(Q − 1)/11⌋ codewords.
A codeword has at most t roots, and with one codeword every 11 cycles the root
queue, which holds the roots of two 4-way blocks, drains when
``CHIEN_PICKS`` roots a cycle keep up with them. The Chase engine's list of a
codeword enters its queue 6 + c cycles after the end row, ahead of the
syndromes, and both leave at the hard result, at most ``CHIEN_REPLAY`` + Q
cycles after the end row. The four contexts keep the Chase guarantee of the
interface specification, which covers four failing codewords in a row.

The figures are those of the formulas at the parameters of the three builds,
which ``make lint-elab`` elaborates. Q is a bound, not a measured figure.
``dv/tests/test_elab_limits.py`` (``make test``) elaborates the reduced build
with slang and then, for each relation, a build that passes with one
parameter changed so that the relation fails (``ILV_LIMIT`` 2 for the replay,
``CHIEN_TAGS`` 8 with 4-way blocks, ``CHIEN_PICKS`` 1 at t = 12,
``CHASE_QUEUE_DEPTH`` 4 and ``CHASE_CONTEXTS`` 2), and expects the relation's
message.

The netlist is built bottom up like the large block. ``make gates-netlist``
calls ``make -C syn gates-synth``, which synthesizes every unit of
``BLOCK_UNITS`` and the two repeated modules with ``BUILD=reduced`` (the
``GATES_BUILD`` of ``syn/Makefile``), and then the glue of the top with the
twelve units as black boxes. ``BUILD=reduced`` selects the overrides
``REDUCED_PARAMS_<top>`` of ``syn/config.mk`` and the flow variant
``<top>_reduced``. The overrides follow from the top's reduced parameters as
the large ones do, and ``CTX_W`` 67 of ``crs_syndrome``, ``OUT_GAP`` 11 and
``LATENCY`` 1012 are the same in every build. ``crs_regs`` is given its reset profile as a packed
number (4250687 for n 63, k 55, t 4, every other field 0), because the flow
passes each override as one key and one value. The timing runs are skipped in
the small and reduced builds, since their netlists only feed simulation
(``TIMING=1`` runs them). ``make -C syn gates-synth GATES_BUILD=small`` still
builds the small netlist.

``syn/gates_join.py`` writes the glue and the fourteen unit netlists to
``build/gates/crs_rsfec_top_reduced.v``. A black-box instance keeps the
parameter values of its parent, which the unit netlist no longer declares, so
the join compares them with the overrides that the unit was built with and
then drops them. It fails on a difference, on an override that the instance
does not set, on a module defined in two netlists and on an instance of a
module that no netlist defines, and then leaves no netlist behind. It also puts
every bit of a long port connection on its own line, because Verilator
refuses a line of more than 40,000 tokens and the H-bank rows of the small
build alone are 18,432 bits.

.. list-table::
   :header-rows: 1

   * - Target
     - Simulator
     - Check
   * - ``make gates-reset``
     - Icarus Verilog 13
     - From an all-X start, both resets held for 8 cycles with every input
       idle, then for 256 cycles from the 8th cycle after the release, every
       control output (``s_axis_rx_tready``, ``m_axis_rx_tvalid``,
       ``s_axis_tx_tready``, ``m_axis_tx_tvalid``, ``apb_pready``,
       ``apb_pslverr``, ``irq``) must be 0 or 1.
   * - ``make gates-test``
     - Verilator 5.052
     - the ``reduced_run`` case of ``dv/tests/top_gates.py`` on the netlist:
       payload codewords with 0 to t errors (t = 4, n = ``N_MAX`` = 63), one
       codeword with t + 1 errors that the one-symbol Chase pattern rescues,
       and one header word of the (15,9) code that the search corrects with
       one sequence, checked by the top-level scoreboard against the model
       and for the rescue and the header also on their own. ``python
       dv/gates/run_top.py --rtl`` runs the same case on the RTL of the
       reduced build with the bound checkers.
   * - ``make gates``
     - both
     - both of the above

Both targets read the netlist with the RVT cell models and ``empty.v`` of the
platform (``$FLOW_HOME/platforms/asap7/verilog/stdcell``) and the behavioural
model of ``fakeram7_256x256`` in ``dv/models``. With ``CELLS=liberty`` they
read cell models that Yosys writes from the functions of the TT Liberty views
instead, with one assignment or one flop a cell and no timing gates. Neither
target runs in CI.

Note that the flow drops the initial value of a register silently, so a flop
without a reset starts from X in Icarus and from a random value in Verilator.
The X check therefore finds any control output that depends on a register
without a reset.

Reduced netlist
~~~~~~~~~~~~~~~

``make gates-netlist`` built the netlist in one piece on commit 74a6a97, in
11 minutes with at most 0.4 GB, and joined it without a duplicate module or a
parameter difference (15 modules from 15 netlists, parameters checked on 14
unit instances). The joined file is 41 MB. Cell counts are those of the flow's
``synth_stat.txt`` of each unit, and run time and peak memory those of its
synthesis step (``1_2_yosys``), one unit at a time on the shared machine.
``syn/summary.sh`` reports every unit of the reduced build as failed, because
it reads the timing summary that the reduced build skips.

.. list-table:: Reduced build netlists (``make gates-netlist``)
   :header-rows: 1

   * - Module
     - Cells
     - Run time (min)
     - Peak memory (MB)
   * - ``crs_regs``
     - 28,491
     - 1.1
     - 272
   * - ``crs_rx_front``
     - 3,794
     - 0.1
     - 163
   * - ``crs_syndrome``
     - 17,484
     - 0.4
     - 178
   * - ``crs_bm``
     - 7,112
     - 0.2
     - 167
   * - ``crs_chien_forney``
     - 42,260
     - 1.2
     - 251
   * - ``crs_delay_buffer``
     - 2,172, 4 of them macros
     - 0.1
     - 160
   * - ``crs_soft_queue``
     - 31,678, 2 of them macros
     - 0.9
     - 324
   * - ``crs_lrs_select``
     - 4,699
     - 0.1
     - 167
   * - ``crs_chase`` without its lane
     - 56,713
     - 1.7
     - 277
   * - ``crs_chase_lane``
     - 937
     - 0.1
     - 160
   * - ``crs_hdr_dec`` without its context
     - 24,155
     - 0.8
     - 271
   * - ``crs_hdr_ctx``
     - 19,260
     - 0.6
     - 176
   * - ``crs_rx_out``
     - 22,423
     - 0.6
     - 210
   * - ``crs_encoder``
     - 45,206, 1 of them a macro
     - 1.4
     - 238
   * - ``crs_rsfec_top`` glue
     - 50
     - 0.0
     - 157

The reduced block has 306,434 cells, 38,342 of them flops and 7 macros, with
one instance of the lane and of the context. This is 15 % of the small build
and close to the 300,000 cells aimed at. The largest units are the Chase
engine (its check keeps 32 links and its four contexts their confidence
stores), ``crs_encoder`` (its solver keeps the cycles and lanes of 32 parity
symbols, and its syndromes, solver terms and parity sets are kept for four
codeword slots), ``crs_chien_forney`` (the contexts of eight codewords in
flight, the 64-row replay ring and the inverter), ``crs_soft_queue`` (the
state of 256 entries in flops) and ``crs_regs`` (two banks of 24 rows of 64
bits in flops and the bank check). Interleave slots in ``crs_encoder``,
``crs_syndrome`` and ``crs_rx_out`` and a shorter queue in
``crs_soft_queue`` would shrink them further, and so would a smaller field.
The reduced case also passes on the RTL at ``GF_M`` 6 (``GF_POLY`` 67, with
the model's reduced build changed to match), and there ``crs_chase``,
``crs_encoder``, ``crs_chien_forney``, ``crs_syndrome``, ``crs_rx_out`` and
``crs_bm`` map to 149,055 cells instead of 191,198 (``make -C syn
BUILD=reduced unit-<unit>`` with those two overrides in a separate
``WORK_HOME``). That build is not adopted, because it leaves the field of the
small build.

The reduced builds before this one had 731,380 cells (on RTL before symbol
interleaving, with 16 symbols a beat and t up to 16) and 927,499 cells (at 4
symbols a beat and 8 parity symbols on the hard path only), because the
Chase engine, the root search and the header decoder kept stages sized by
the package's limits.

Small netlist (earlier runs)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit of the small build was synthesized, two runs at a time, and joined
without a duplicate module or a parameter difference (15 modules, parameters
checked on 36 black-box instances). The runs were started as the ``units``
target in two queues and ``unit-crs_rsfec_top``, followed by
``make -C syn gates-join``, so ``gates-synth`` itself has not been run in one
piece. Run time and peak memory are those of the flow's synthesis steps on the
shared machine (load 10 to 30 on 8 cores).

.. list-table:: Small build netlists (``make -C syn gates-synth``)
   :header-rows: 1

   * - Module
     - Cells
     - Instances
     - Run time (s)
     - Peak memory (MB)
   * - ``crs_regs``
     - 141,544
     - 1
     - 2,479
     - 628
   * - ``crs_rx_front``
     - 9,054
     - 1
     - 51
     - 304
   * - ``crs_syndrome``
     - 32,957
     - 1
     - 390
     - 355
   * - ``crs_bm``
     - 69,526
     - 1
     - 637
     - 434
   * - ``crs_chien_forney``
     - 107,650
     - 1
     - 892
     - 531
   * - ``crs_delay_buffer``
     - 4,779 and 6 macros
     - 1
     - 51
     - 294
   * - ``crs_soft_queue``
     - 38,692 and 2 macros
     - 1
     - 248
     - 377
   * - ``crs_lrs_select``
     - 25,454
     - 1
     - 218
     - 343
   * - ``crs_chase`` without its lanes
     - 310,952
     - 1
     - 3,484
     - 1,449
   * - ``crs_chase_lane``
     - 5,292
     - 8
     - 229
     - 293
   * - ``crs_hdr_dec`` without its contexts
     - 244,135
     - 1
     - 3,117
     - 1,461
   * - ``crs_hdr_ctx``
     - 62,454
     - 16
     - 513
     - 435
   * - ``crs_rx_out``
     - 23,168
     - 1
     - 240
     - 335
   * - ``crs_encoder``
     - 63,403 and 2 macros
     - 1
     - 688
     - 426
   * - ``crs_rsfec_top`` glue
     - 17
     - 1
     - 58
     - 163

With every instance counted, the block has 2,112,931 cells, 142,550 of them
flops, and 10 macros. The 16 header contexts make up 999,264 of the cells,
and the joined file is 157 MB.

Simulation runs
~~~~~~~~~~~~~~~

Run time is wall time and memory the peak resident size, both from
``/usr/bin/time``. The reduced case passes on the RTL of the reduced build
with every bound checker, and the shipped top-level tests pass on the same
commit.

.. list-table:: Checks of the reduced build
   :header-rows: 1

   * - Command
     - Result
     - Run time
     - Peak memory
   * - ``python dv/gates/run_top.py --rtl``
     - passes: 10 payload codewords with corrections, the rescue and the
       header (decoded by the search) equal to the model
     - 0.7 min, with the bench already built
     - 0.4 GB
   * - ``make gates-reset``
     - passes: every control output 0 or 1 in the 256 cycles after reset
       (``s_axis_rx_tready`` 1, ``s_axis_tx_tready`` 1, ``apb_pready`` 1,
       the others 0)
     - 1.0 min
     - 3.2 GB
   * - ``make gates-test CELLS=platform`` (the platform cell models, the
       default of the target at the time)
     - fails: the first payload codeword's first output beat is missing
       (``m_axis_rx_tvalid`` low 1,024 cycles after its first input beat),
       108 output beats differ from the model, ``CNT_CW`` reads 2 instead of
       13, and the header is reported corrected where the model has it
       valid
     - 52 min, nearly all of it verilating and compiling
     - 7.5 GB
   * - ``make gates-test`` (cell models from the Liberty files)
     - passes: 10 payload codewords with corrections, the rescue and the
       header equal to the model
     - 55 min, nearly all of it verilating and compiling
     - 6.0 GB
   * - ``python dv/gates/run_top.py --rtl --macros`` (``CRS_ASAP7_MACROS``
       defined, as in synthesis)
     - passes, so the macro path of ``crs_ram_sp`` with the behavioural
       model of the macro matches the model
     - 0.7 min
     - 0.4 GB
   * - ``pytest -n 2 dv/tests``
     - the 79 shipped top-level tests pass
     - 13.1 min
     - 1.7 GB
   * - ``make lint-elab JOBS=1``
     - passes, with the reduced build's three steps (``elab-reduced`` 15 s,
       ``lint-verilator-reduced`` 4 s, ``lint-slang-reduced`` 2 s)
     - 5.8 min
     - 5.5 GB

The failure with the platform models comes from the simulator. Each unit's
netlist was driven in Icarus with the inputs that the unit saw in the passing
RTL case (recorded at its ports with the macro wrappers of synthesis), and
every one of the twelve units, ``crs_chase_lane`` and ``crs_hdr_ctx`` matched
the RTL outputs on every cycle, apart from X in data flops before their first
load. The same replay in Verilator 5.052 diverges in ``crs_rx_front``, where
the flop ``accept_s2`` takes the value that ``accept_s1`` receives on the same
edge. Two chained ``DFFASRHQNx1_ASAP7_75t_R`` cells (a flop with asynchronous
set and reset, modelled by a sequential table) shift a stage early in
Verilator and not in Icarus, while two chained ``DFFHQx4_ASAP7_75t_R`` cells
and every combinational cell of the netlist agree in both. ``make gates-test``
therefore runs Verilator on the cell models that Yosys writes from the
Liberty files, with which the replays of ``crs_rx_front`` and ``crs_rx_out``
match, and ``make gates-reset`` keeps the platform models, whose tables keep
X after reset as that check needs. ``CELLS=liberty`` or ``CELLS=platform``
gives both targets the same models. The replays were run with scripts that
are not part of the repository.

The earlier reduced netlist of 731,380 cells left reset from X in Icarus with
every control output known (``make gates-reset``, 19.5 minutes, 7.5 GB), and
its top-level case was stopped twice by the out-of-memory killer while
Verilator built it (7.1 GB with every signal public, 4.5 GB with only the
ports public). Icarus reports ``sorry`` for the conditional edge paths of the
flop models' specify blocks, which it ignores, and pads the bench's wide ports
to the reduced build's widths.

Small netlist runs
^^^^^^^^^^^^^^^^^^

Neither check has a result on the small netlist. Every run below was stopped
before the first simulated cycle, while it held most of the free memory of the
shared machine (24 GB) and had not finished compiling the netlist.

.. list-table::
   :header-rows: 1

   * - Run
     - Cell models
     - Outcome
   * - ``make gates-test``
     - platform RVT
     - stopped in verilation after 3.5 minutes at 13.8 GB and still growing,
       with 1 GB of the machine left
   * - ``make gates-test CELLS=liberty``
     - Liberty functions
     - stopped in verilation after 16 minutes, level at 13.2 GB (13.3 GB peak)
       for the last 13 of them, no C++ written
   * - ``iverilog`` on ``crs_hdr_dec`` and its contexts alone (1.24 million
       cells)
     - platform RVT
     - stopped after 25 minutes of compilation at 7 GB, not finished
   * - ``make gates-reset CELLS=liberty``
     - Liberty functions
     - stopped after 6.5 minutes of compilation at 14.9 GB and still growing,
       with 1 to 2 GB of the machine left

Verilator needs more than 13 GB and Icarus more than 15 GB for this netlist
before the first cycle, which the shared machine could not give beside its
other jobs. Both checks are still to be run on a machine with more free
memory.

Limits of these results
-----------------------

Synthesis slack has no wire delay, no clock skew and no buffering of
high-fanout nets, and only the WC corner is reported after synthesis. The
layout figures include all of these, at both corners, but only for the
units that reached the end of a layout run (section Layout results). Every
other unit has synthesis figures only.

The block's timing leaves out the paths through the four synchronized reset
nets, which only layout buffers, and the block has not been laid out.
