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

The figures below are from ``make synth`` on commit ``8fb815a``. Cells and area
are the Yosys statistics of the mapped netlist, macros included. Slack is the
worst setup slack at the WC corner after synthesis, over all paths and over
register-to-register paths alone. No wire parasitics exist before placement,
so every slack is optimistic. Time (wall clock, on a shared machine with two
units at a time) and peak memory cover the synthesis steps of the flow for one
unit.

.. list-table:: Results of ``make synth``
   :header-rows: 1

   * - Unit
     - Cells
     - Area (µm²)
     - Macros
     - Worst slack (ps)
     - Register to register (ps)
     - Time (s)
     - Peak memory (MB)
   * - ``crs_rx_front``
     - 28,539
     - 4,732
     - 0
     - 1,382
     - 1,485
     - 33
     - 354
   * - ``crs_syndrome``
     - 100,832
     - 13,669
     - 0
     - 1,127
     - 1,386
     - 676
     - 498
   * - ``crs_bm``
     - 97,619
     - 12,203
     - 0
     - 1,338
     - 1,365
     - 405
     - 495
   * - ``crs_chien_forney``
     - 212,683
     - 28,219
     - 0
     - 1,037
     - 1,184
     - 1,157
     - 1,002
   * - ``crs_delay_buffer``
     - 11,576
     - 23,599
     - 8
     - 1,141
     - 1,627
     - 23
     - 311
   * - ``crs_soft_queue``
     - 30,394
     - 9,768
     - 2
     - 753
     - 1,294
     - 69
     - 357
   * - ``crs_rx_out``
     - 70,264
     - 9,525
     - 0
     - 1,128
     - 1,406
     - 328
     - 439
   * - ``crs_encoder``
     - fails
     -
     -
     -
     -
     -
     -
   * - ``crs_regs``
     - 143,372
     - 19,124
     - 0
     - −1,121
     - −793
     - 842
     - 634

Only ``crs_regs`` fails setup, with 19,171 failing endpoints (see below). The
worst path of each other unit starts or ends at a port, where 417 ps of the
period are given to the neighbouring unit.

The worst path of ``crs_soft_queue`` is the combinational probe from
``out_queue_probe_entry`` through the 256-entry live and start-row multiplexers
to ``queue_out_probe_live``. In the block this path starts and ends at
``probe_entry_q`` of ``crs_rx_out`` and adds up to about 1.1 ns before wires,
so it is the first path to check after placement. The longest
register-to-register path outside ``crs_regs`` is the root-search queue of
``crs_chien_forney`` (from ``u_compact.out_split_q`` to ``u_roots.queue_q``,
1,184 ps).

The worst paths of every unit, as start and end points with their slack, and
the full worst path of each class (register to register, input to register,
register to output, input to output) are written to
``build/syn/reports/asap7/crs_rsfec/<unit>/synth_timing.txt``.

Findings
--------

``crs_regs`` misses timing in the header H banks (``crs_hbank``):

.. list-table::
   :header-rows: 1

   * - Path
     - Slack (ps)
   * - ``g_hbank[1].u_hbank`` ``search_q.seqs`` to ``apb_pslverr``
     - −1,121
   * - ``g_hbank[0].u_hbank`` ``search_q.seqs`` to ``rows_q`` (every row bit)
     - −793

Both paths start at ``search_q.seqs`` (``hbank_desc_q[48]`` in the netlist) and
run through ``limits_ok`` and ``limit_sum``, which the loop over the
16 extension limits builds from ``search_q.seqs`` in the write cycle: 16
products ``limit_q[seq] * bound_factor_q`` compared with ``bound_rhs_q``, and a
chain of 16 conditional additions. The result goes through ``check_ok`` into
``hbank_refused``, which drives ``apb_pslverr`` and gates ``content_wr`` and so
the enables of all 9,216 row flops of the bank. About 2.5 ns of logic lies
before the fan-out to the row enables, so registering ``check_ok`` alone is not
enough. The check needs two register stages, for example the sum and the
products in one and the comparisons in the next, with a wait state on the
control write if the result is not settled when the write arrives (the limits
and the descriptor only change while the bank is not valid). The row writes
never depend on ``check_ok``, because a row write is refused only when the bank
is valid or in use. Writing ``content_wr`` without the control-word term removes
the path to ``rows_q`` at once.

Most of the area of ``crs_regs`` is the two H banks, whose ``rows_q`` arrays
(24 rows of 384 bits, 9,216 bits each) are flops, 18,432 in all and about
6,700 µm². The flow's memory check does not see them because
``hbank_rows_q`` exports every row at once. They are arrays over 4,096 bits
held in flops rather than in ``crs_ram_sp`` macros, which is only right if the
header decoder needs every row in the same cycle.

``crs_encoder`` stops at the flow's memory check, so it has no netlist. Two
arrays exceed 4,096 bits:

- ``u_insert.u_delay_ram`` (``crs_ram_tp`` in ``crs_enc_insert``), 32 words of
  514 bits, 16,448 bits in all. ``crs_ram_tp`` has no macro view and the
  fakeram macros have one port, so the delay line must be built on
  ``crs_ram_sp`` with one access a cycle, for example two beats a word written
  and read on alternate cycles as in ``crs_delay_buffer``.
- ``ForneyFactor[ev_t_q][lane_deg]`` in ``crs_enc_solve``, a constant table
  indexed by t that Yosys turns into a ROM of 32 words of 320 bits
  (10,240 bits). The lookup stays in logic when no single constant table
  exceeds 4,096 bits, for example with the table split by t into parts of
  8 rows (2,560 bits each).

``crs_chase`` (not yet in ``rtl/crs_rsfec.f``) stops at the same check on
``u_syn_fifo``, a ``crs_ram_tp`` of 16 words of 377 bits (6,032 bits).

``crs_delay_buffer`` contains 8 macros, not 10. Nothing reads ``conf_rdata``
yet, so synthesis removes the confidence array (``u_conf_ram``, 2 macros) as
unused. Its area is counted once the Chase engine reads it.

Limits of these results
-----------------------

Only synthesis and static timing after synthesis were run. There is no
floorplan, placement, clock tree or routing, so the slacks have no wire delay,
no clock skew and no buffering of high-fanout nets, and hold, recovery and
removal were not checked. Only the WC corner was reported, although both
corners are loaded.

The whole block (``crs_rsfec_top``) was not synthesized. With the flow's
memory check it stops at the encoder's arrays. A run with the check raised to
20,000 bits, on a working copy just before commit ``8fb815a``, was stopped
after 46 minutes, still in ABC mapping, with about 4.4 GB in use, so no figure
is given for it. ``crs_lrs_select`` and
``crs_chase`` are not in ``rtl/crs_rsfec.f`` yet and have no figures in the
table.
