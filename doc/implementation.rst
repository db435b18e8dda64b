Implementation
==============

The large build is synthesized for the ASAP7 PDK at 480 MHz (a 2,083 ps
period) with OpenROAD-flow-scripts. Yosys reads the RTL through its slang
frontend, flattens each top and maps it to the RVT standard cells of the slow
corner, and OpenSTA then checks setup at the WC corner on the mapped netlist.
Because the whole block is expected near a million cells, every unit of
``rtl/crs_rsfec.f`` is synthesized as its own top from the same configuration
and constraints, with the parameter values that ``crs_rsfec_top`` gives it in
the large build.

Running
-------

``make synth`` calls ``make -C syn synth``, which needs ``FLOW_HOME`` set to the
``flow`` directory of OpenROAD-flow-scripts. The units are chosen with
``UNITS``, for example:

.. code-block:: text

   make -C syn synth UNITS="crs_syndrome crs_bm"

Each unit runs the flow's ``synth`` target and then ``syn/sta.tcl`` on the
result, and a table of all chosen units is printed at the end and written to
``build/syn/summary.txt``. Units are independent, so ``-j`` runs them side by
side. Every flow output stays under ``build/syn``, with one flow variant per
unit, and the log of a unit is ``build/syn/<unit>.log``. ``UNITS=crs_rsfec_top``
synthesizes the whole block. The run ends with an error when any unit failed.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``syn/config.mk``
     - flow configuration, the parameters of each unit
   * - ``syn/crs_rsfec.sdc``
     - constraints for the block and for every unit
   * - ``syn/sta.tcl``
     - setup reports at the WC corner after synthesis
   * - ``syn/Makefile``, ``syn/summary.sh``
     - unit runs and the results table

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
   * - ``MACRO_PLACE_HALO``, ``GDS_ALLOW_EMPTY``
     - ``2 2``, ``fake.*``
     - for later stages, the fakeram macros have no layout
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 4,096 (flow default)
     - a larger array must use ``crs_ram_sp`` and its macros
   * - ``SYNTH_HIERARCHICAL``, ``SYNTH_MINIMUM_KEEP_SIZE``
     - 1 and 10,000, for ``crs_rsfec_top`` and ``crs_hdr_dec`` only
     - a module instantiated many times (Fano contexts, Chase lanes) is mapped
       once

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
       ``CTX_W`` 57 (the width of ``crs_hard_ctx_t``)
   * - ``crs_bm``
     - ``GF_M`` 10, ``GF_POLY`` 1033, ``PAR`` 32, ``STAGES`` 3,
       ``ITER_PER_STAGE`` 11, ``CTX_W`` 57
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

The minimum output delay is negative because it is the receiver's hold time
less the shortest external path, which is taken as 5 % of the period.

``rst_n`` and ``presetn`` of ``crs_rsfec_top`` are false paths. Both assert
asynchronously and are released inside the block by ``crs_reset_sync`` on a
clock edge, so no timed path starts at either port. The exception applies to
the whole block only. A unit's ``rst_n`` and ``rst_edge_n`` come from the
synchronizer flops in the block and stay timed. There are no other exceptions.

Before placement only data pins are checked. The reset nets have no buffers
yet, so ``syn/sta.tcl`` turns off recovery and removal checks, which are left
for the placed design.

Results
-------

The figures below are from ``make synth``, one unit at a time. Cells and area
are the Yosys statistics of the mapped netlist, macros included. Slack is the
worst setup slack at the WC corner after synthesis, over all paths and over
register-to-register paths alone. No wire parasitics exist before placement,
so every slack is optimistic. Each unit took from half a minute
(``crs_delay_buffer``) to 38 minutes (``crs_hdr_ctx``, on a heavily loaded
machine) to synthesize, with at most 1 GB of memory.

.. list-table:: Results of ``make synth``
   :header-rows: 1

   * - Unit
     - Cells
     - Area (µm²)
     - Macros
     - Worst slack (ps)
     - Register to register (ps)
   * - ``crs_rx_front``
     - 28,539
     - 4,732
     - 0
     - 1,382
     - 1,485
   * - ``crs_syndrome``
     - 100,832
     - 13,669
     - 0
     - 1,127
     - 1,386
   * - ``crs_bm``
     - 97,619
     - 12,203
     - 0
     - 1,338
     - 1,365
   * - ``crs_chien_forney``
     - 212,683
     - 28,219
     - 0
     - 1,037
     - 1,184
   * - ``crs_delay_buffer``
     - 11,576
     - 23,599
     - 8
     - 1,141
     - 1,627
   * - ``crs_soft_queue``
     - 30,394
     - 9,768
     - 2
     - 753
     - 1,294
   * - ``crs_rx_out``
     - 70,264
     - 9,525
     - 0
     - 1,128
     - 1,406
   * - ``crs_encoder``
     - 165,813
     - 35,687
     - 5
     - 999
     - 1,191
   * - ``crs_regs``
     - 141,672
     - 18,754
     - 0
     - 409
     - 461
   * - ``crs_hdr_ctx``
     - 62,454
     - 6,484
     - 0
     - 259
     - 627

The first run found two misses, both fixed in the RTL, and the figures of
``crs_encoder`` and ``crs_regs`` above are from the second run:

* ``crs_regs`` missed by 1,121 ps. The H-bank check summed and compared the 16
  extension limits in the write cycle and drove ``apb_pslverr`` and the enables
  of all 9,216 row flops of a bank. The check now runs in four register stages
  from the stored descriptor, a control write that follows a descriptor write
  waits until the check of the current contents is ready, and the row write
  enable no longer depends on the check.
* ``crs_encoder`` stopped at the flow's memory check. Its delay line was a
  two-port array of 16,448 bits with no macro view, and a constant table of
  Forney factors became a ROM of 10,240 bits. The delay line now uses
  ``crs_ram_sp`` with two beats a word, written and read on alternate cycles,
  and the table is split by t into parts of 2,560 bits.

``crs_hdr_ctx``, one Fano context of the header decoder, missed by 1,705 ps in
its first run (43,400 cells, 4,670 µm², register to register −1,454 ps). Both
misses were fixed in the RTL, and the row above is from the run after the fix:

* The path update summed the 24 parity-bit metrics as a chain of adds in its
  own cycle, then compared the sum with the stored metric and loaded the best
  path. The sum is now formed in a balanced tree for the state that an
  extension reaches and registered at the extension into depth K, so the update
  cycle holds one add and two compares.
* The move decision chose the window refill address, and a 384-to-1 read of the
  word bits and of a column of all 24 H rows closed the cycle into the window
  registers. A report to those registers on the first netlist gave −434 ps. The
  window now holds depths l − 2 to l + 1, and two read ports addressed from the
  registered depth fetch l + 2 and l − 3, so the decision only selects the new
  contents. The second read port is most of the growth from 43,400 cells.

The worst path of ``crs_hdr_ctx`` now runs from the metric table input through
the branch metric, the add and the threshold compare to ``ext_req_d``. The context alone does
not cover the extension grant, which in ``crs_hdr_dec`` runs from the requests
of all 16 contexts back into their move registers. The grant is now a prefix
count of the requests against the room left under the global count instead of
a chain of 13-bit increments. That loop is timed only in a run of
``crs_hdr_dec``.

The worst path of ``crs_soft_queue`` is the combinational probe from
``out_queue_probe_entry`` through the 256-entry live and start-row multiplexers
to ``queue_out_probe_live``. In the block this path starts and ends at
``probe_entry_q`` of ``crs_rx_out`` and adds up to about 1.1 ns before wires,
so it is the first path to check after placement. The worst path of
``crs_regs`` now starts at the counter event input, and its worst
register-to-register path is the first stage of the bank check.

Open items
----------

``crs_chase``, ``crs_lrs_select`` and ``crs_hdr_dec`` are not in the results
table. ``crs_chase`` stops at the memory check on two waiting queues built on
``crs_ram_tp`` (16 words of 377 bits and 16 of 168 bits), which has no macro
view. Its sub-modules ``crs_chase_lane``, ``crs_chase_check``,
``crs_chase_forney``, ``crs_chase_rows``, ``crs_chase_pre`` and
``crs_chase_win`` were synthesized alone and meet the clock with at least
964 ps of slack, and ``crs_lrs_select`` with 998 ps. ``crs_chase_lanes`` was not
synthesized, and ``crs_hdr_dec`` has no figure yet.

The H banks of ``crs_regs`` hold 18,432 bits in flops, because each of the 16
Fano contexts reads two columns of H in every cycle.

Limits of these results
-----------------------

Only synthesis and static timing after synthesis were run. There is no
floorplan, placement, clock tree or routing, so the slacks have no wire delay,
no clock skew and no buffering of high-fanout nets, and hold, recovery and
removal were not checked. Only the WC corner was reported, although both
corners are loaded.

The whole block (``crs_rsfec_top``) was not synthesized. It stops at the
memory check on the Chase engine's queues, and an earlier run of the block with
the check raised to 20,000 bits was stopped after 46 minutes, still in ABC
mapping, with about 4.4 GB in use, so no figure is given for it. The plan
expects about a million cells, so layout (``make pnr``) will run at reduced
size or unit by unit.
