Synthesis and timing
====================

Dentex-PP is synthesized and timed unit by unit with the stock OpenROAD flow
scripts on the ASAP7 PDK at 320 MHz (3.125 ns). Every unit is run from the
same flow configuration (``syn/config.mk``) and the same constraints
(``syn/constraint.sdc``), so the figures of different units can be compared.
Yosys keeps the module hierarchy, which lets the summary split
the cells of a unit by submodule. Each unit is then timed with OpenSTA at the
slow (WC) and fast (BC) corners, once on the netlist as synthesized and once
after ``repair_design`` has buffered the high-fanout nets. No unit is placed,
so the clocks are ideal and the wires carry no load.

Running the flow
----------------

You need the flow scripts in ``FLOW_HOME``. ``make synth`` runs every unit in
turn, never two at once, and ends with a table of the results.
``make synth-UNIT`` runs one unit. The work folder of a unit is
``build/syn/UNIT``, and its ``summary.txt`` holds the cells, the area, the
slacks, the peak memory of each step, the cells of every submodule and the
boundary check described below. A run fails when a flow step fails or times
out, or when a report or one of its sections is missing.

.. list-table:: Run options
   :header-rows: 1
   :widths: 25 75

   * - Variable
     - Use
   * - ``SYN_TIMEOUT``
     - Time limit of each flow step in seconds (default 10,800).
   * - ``SYN_TIMING_ONLY=1``
     - Time the netlist of an earlier run again without synthesizing it.

.. list-table:: Units
   :header-rows: 1
   :widths: 22 18 20 40

   * - Target
     - Top
     - Parameters
     - Contents
   * - ``synth-frontend``
     - ``dtx_front_end``
     - channel 0, 512 rows
     - One channel front end with its 32 KiB packet buffer. The CPU front end
       is the same RTL with 256 rows.
   * - ``synth-entry``
     - ``dtx_syn_entry``
     - none
     - The three reorder queues, the pipe entry arbiter and the checksum
       pre-sum, wired as in ``dtx_core`` by a wrapper in ``syn/wrap``.
   * - ``synth-config``
     - ``dtx_config``
     - ingress, 8 stages
     - The configuration unit.
   * - ``synth-stage-exact``
     - ``dtx_stage``
     - ``FEATURES`` 9
     - A stage with exact match and stateful memory.
   * - ``synth-stage-lpm``
     - ``dtx_stage``
     - ``FEATURES`` 11
     - A stage with exact match, LPM and stateful memory.
   * - ``synth-stage-ternary``
     - ``dtx_stage``
     - ``FEATURES`` 13
     - A stage with exact match, ternary match and stateful memory.
   * - ``synth-deparser``
     - ``dtx_deparser``
     - none
     - The deparser.
   * - ``synth-output``
     - ``dtx_output``
     - ingress
     - The output unit with its three rejoin engines.
   * - ``synth-parser_table_port``
     - ``dtx_parse_state_table``
     - ``PORTS`` 1
     - The double-banked state table with the search port of one engine.
   * - ``synth-parser_engine``
     - ``dtx_parser``
     - ``ENGINES`` 1
     - One parser engine with its state table, context allocation and
       completion.
   * - ``synth-parser``
     - ``dtx_parser``
     - see ``syn/run.sh``
     - The parser.

The stage features are packed as exact, ternary, lpm and stateful, so 9 is
exact and stateful. Together the units hold every module of ``dtx_core``
except the reset synchronizer.

Constraints
-----------

.. list-table:: Constraints
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Value
   * - Clock ``clk_i``
     - 3,125 ps
   * - Input and output delay, maximum
     - 937.5 ps (30% of the period) on every data port
   * - Input and output delay, minimum
     - 156.25 ps (5% of the period) on every data port
   * - ``rst_ni``
     - False path, because it is asserted asynchronously and released
       through a synchronizer
   * - Recovery and removal
     - Not checked before placement, because the reset tree is not buffered

Why the build is synthesized unit by unit
-----------------------------------------

A stage alone is close to a million cells (989,559 for a stage with the
exact table only), and the ingress build holds eight stages beside the
deparser, the output unit and the units in front of the pipe, roughly ten
million cells in all. Yosys needed about 3.4 KB per cell on the units below
(1.0 GB for the 296,092 cells of the output unit), so a run of the whole
build would need more than the 24 GB of the machine that runs it, and it
would take many hours. A flat run of one stage with exact, ternary and
stateful memory was stopped after 27 minutes in the memory passes at
2.6 GB. The units are therefore synthesized one at a time, each at full
size, and the boundary check below shows where a unit figure also holds
for the whole build. Layout of more than 40,000 cells is done unit by unit
or at reduced sizes for the same reason.

Unit boundaries
---------------

The figure of a unit holds for the whole build only where a path that
crosses a unit boundary is registered on at least one side. Otherwise the
output logic of one unit and the input logic of the next share one cycle,
while each unit was timed as if it had 70% of the period to itself.

``syn/timing.tcl`` checks every port bit of the netlist as synthesized. It
follows the net of an input port forward, and the net of an output port
back, through buffers and inverters (every ASAP7 flip-flop has an inverted
output), and classifies the bit by the cells it reaches.

.. list-table:: Port classes
   :header-rows: 1
   :widths: 20 80

   * - Class
     - Meaning
   * - registered
     - Only flip-flops or RAM macros are reached.
   * - logic
     - At least one logic gate is reached before a flip-flop.
   * - feedthrough
     - A port that is joined to a port of the other direction through
       buffers only.
   * - constant
     - An output tied high or low.
   * - unused
     - An input that reaches no cell and no output.

It also reports the worst slack at the slow corner of the paths that end at
an output, and counts the outputs whose worst path starts at an input port.
That count finds combinational paths through a unit, but it can miss an
input-to-output path that is hidden behind a slower path from a register.

The check has been run on the front end and on the output unit. The run of
the entry unit was stopped before its boundary report, and the other units
have not been run yet.

.. list-table:: Ports that are not registered
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Ports
   * - Front end
     - ``admit_epoch_o`` is a feedthrough of ``epoch_i``. Six bits of
       ``context_take_o``, two bits of ``hdr_beat_o`` and one bit of
       ``tail_o`` are feedthroughs of inputs. ``admit_o``, ``s_tready_o``,
       one bit of ``context_take_o`` and ``buf_read_data_o`` (the RAM read
       multiplexer) are driven by logic. Ten outputs have their worst path
       from an input, the worst being ``credit_ready_i`` to
       ``context_take_o`` at +0.78 ns. Every input except the two
       ``buf_read_row_i`` bits that go straight to the RAM macros passes
       through logic before its first flip-flop, apart from ``epoch_i``
       (which only drives ``admit_epoch_o``) and one unused bit of
       ``s_tuser_i``.
   * - Output unit
     - ``credit_ready_o``, ``buf_read_o``, ``buf_free_o`` and every stream
       output are driven by logic. The used bits of ``admit_i``,
       ``bank_regs_i``, ``buf_read_data_i``, ``buf_rows_used_i``,
       ``credit_return_i``, ``deparsed_i`` and ``result_i`` pass through
       logic. Six outputs have their worst path from an input, the worst
       being ``buf_rows_used_i`` to ``buf_read_o`` at +0.74 ns.

Five connections between the front end and the output unit have logic on
both sides, so the unit figures do not cover them: ``admit``,
``credit_ready``, ``buf_read`` with ``buf_read_row``, ``buf_free`` and
``buf_read_data``. Their full paths have not been timed. Either side must
register these signals before the unit figures can stand for the build.
``admit_o`` also reaches the configuration unit and the reorder queues, and
``context_take_o`` reaches the parser, which are still to be checked.

Results
-------

Slacks are in nanoseconds at the slow (WC) and fast (BC) corners, raw as
synthesized and buffered after ``repair_design``. Peak memory is that of the
Yosys step. Cells include the RAM macros, whose count is given apart.

.. list-table:: Unit results
   :header-rows: 1
   :widths: 16 10 8 9 10 10 10 10 9 8

   * - Target
     - Cells
     - Macros
     - Area (um2)
     - WC setup raw, buffered
     - WC hold raw
     - BC setup raw
     - BC hold raw
     - Yosys peak, time
     - Status
   * - ``synth-frontend``
     - 7,979
     - 32
     - 9,722
     - +0.77, +0.77
     - +0.08
     - +1.03
     - +0.04
     - 0.3 GB, 1 min
     - Complete
   * - ``synth-entry``
     - 190,002
     - 144
     - 38,482
     - -0.42, not run
     - +0.07
     - +1.14
     - +0.03
     - 0.8 GB, 21 min
     - Timing stopped before the buffered figures
   * - ``synth-output``
     - 296,092
     - 318
     - 66,829
     - +0.74, +0.74
     - +0.08
     - +1.01
     - +0.03
     - 1.0 GB, 20 min
     - Timed, summary file not written
   * - ``synth-parser_table_port``
     - 392,301
     - 0
     - 54,780
     - +0.54, +0.54
     - +0.10
     - +0.91
     - +0.05
     - 1.2 GB, 21 min
     - Complete, with ``ABC_AREA=1``
   * - ``synth-parser_engine``
     - 677,630
     - 20
     - 94,788
     - +1.32, +1.32
     - +0.07
     - +1.83
     - +0.03
     - 2.0 GB, 31 min
     - Complete, with ``ABC_AREA=1``

The two parser targets were run with ``ABC_AREA=1`` in the environment,
because ABC's speed script did not finish on one engine within an hour.
The worst path of the state table runs from the search-key input through
the compare of both banks and the priority encoder to the index output,
with the input and output budgets of the constraints on either side. The
worst path of the engine runs from the RAM-side bank register to the gather
enables of the extraction, so every path of the two-cycle transition loop
has more slack than +1.32 ns at WC on the raw netlist.

``synth-config``, the three stage targets, ``synth-deparser`` and the
six-engine ``synth-parser`` have not finished with this flow yet. The machine was shared with other runs, so the
times above are longer than the same runs take on an idle machine.

The raw output unit passes at WC because each bank of a header buffer has
its own read address register. With one shared row register, which drove
the address pins of all 96 macros of a buffer, the raw netlist failed by
0.99 ns.

The entry unit fails the raw netlist at WC by 0.42 ns. The worst path starts
at the read index of a reorder queue (``fetch_seq_q``) and fans out through
one inverter to the read multiplexer of the 32-entry tail array, which stays
in flip-flops because it is below 4,096 bits. The index needs a copy per
slice of the array so that the raw netlist passes.

The largest submodules of the output unit are the three header buffers
(28,600 cells each), the three rejoin engines (31,000 each, of which 14,000
are the four-beat output FIFO) and the three fetch engines (28,700 each).
The RTL puts most of a header buffer in the write multiplexer that rotates
the five rows of a header onto the eight banks. Only one source writes per
cycle, so the output unit now rotates the rows once and feeds all three
buffers. That change was made after the run above, so its saving has not
been measured yet.
