========================
Japonica-LBIST Synthesis
========================

.. sectnum::

Synthesis Flow
==============

``make synth`` synthesizes the full-size block (``jlb_top``) and every unit that is also built
alone. The cells are the RVT standard cells of the ASAP7 platform of OpenROAD-flow-scripts, at
the slow (SS) corner with NLDM timing, and the cells that the platform bars from use are barred
here as well. Registers keep their polarity, so the netlist can be proved against the RTL. Each
top gets its reports and netlist in ``build/synth/<top>/``, and ``build/synth/summary.txt``
holds one line for each top. The synthesis tool and its settings are described in
``tools/README.rst``.

The constraints are ``syn/jlb_top.sdc`` for the block and ``syn/jlb_unit.sdc`` for a unit
built alone, which takes the unit's name from ``DESIGN_NAME``. Both are written for the layout
flow as well. Times are in ps.

.. list-table:: Clocks and port delays
   :header-rows: 1
   :widths: 18 16 66

   * - Item
     - Value
     - Notes
   * - ``clk``
     - 2222 ps
     - 450 MHz, controller, ring and scan
   * - ``tck``
     - 20000 ps
     - 50 MHz, JTAG. Unrelated to ``clk``.
   * - Input delay
     - max 30 %, min 0
     - Of the period of the port's clock, on every input
   * - Output delay
     - max 30 %, min 0
     - Of the period of the port's clock, on every output
   * - Crossing bound
     - max 2222 ps
     - Every path between ``clk`` and ``tck``, clock latency not counted, no hold check

The clocks ``clk`` and ``tck`` come from unrelated sources, so no hold check between them means
anything, and the constraints take every path between them out of hold timing. The setup side is
bounded instead of cut. Every crossing path must arrive within one ``clk`` period (2,222 ps),
counted without clock latency. The bound is needed for the bundled data of the handshake crossing
in the unlock unit. Its capture register loads only after the request toggle has passed the two
synchronizer flops and two more delay flops, so the data must settle within the synchronizer's
latency of two destination cycles, which is 4,444 ps with ``clk`` as destination and 40,000 ps
with ``tck``. The same bound on the synchronizer and reset synchronizer inputs keeps the request
no later than its data.

The JTAG ports (``jtag_*``, ``trst_n``) belong to ``tck`` and all other synchronous ports to
``clk``. The asynchronous inputs (``por_n``, ``rst_n``, ``trst_n``, ``key_on``, ``key_off``,
``abort_req``, ``dom_iso_ack``, ``dom_rst_ack`` and ``dom_pwr_on``) also get delays, and a false
path from the port. Each of them is read only by the first flop of its synchronizer, or clears
flops asynchronously and is released through a reset synchronizer. The constraint files give
the reason for every exception.

Synthesis Results
=================

The figures below were measured by ``make synth`` after the unit timing fixes (the sequencer
clears its counters in every idle cycle, each session context registers ``STATUS_TIMEOUT``, the
ring builder decodes its window strobes per destination and the register block decodes the fail
log pop in the APB setup phase). That run used the earlier constraints, which cut the paths
between ``clk`` and ``tck`` instead of bounding them, so its ``tck`` figures are left out. The slack
is timed with ideal clocks and wires by fan-out, with 30% of the period as delay on every port
of a unit built alone. Hold is not timed in synthesis.

.. list-table:: Synthesis at the slow corner
   :header-rows: 1
   :widths: 30 22 22 26

   * - Top
     - Cells
     - Flops
     - WNS clk, ideal (ps)
   * - ``jlb_top``
     - 191,911
     - 47,182
     - +153.4
   * - ``jlb_domain``
     - 27,842
     - 6,584
     - +239.2
   * - ``jlb_sched``
     - 42,890
     - 10,971
     - +235.5
   * - ``jlb_regs``
     - 8,416
     - 2,112
     - +131.7
   * - ``jlb_snet_host``
     - 26,395
     - 6,908
     - +97.3
   * - ``jlb_snet_node``
     - 1,321
     - 363
     - +723.4
   * - ``jlb_ep``
     - 13,693
     - 3,273
     - +79.9
   * - ``jlb_dp``
     - 12,933
     - 2,951
     - +296.5
   * - ``jlb_iso``
     - 221
     - 40
     - +827.9
   * - ``jlb_auth``
     - 3,978
     - 1,124
     - +438.1

Every top meets 450 MHz on ``clk``. Before the fixes, three units built alone missed it with
ideal clocks, with their worst paths starting at an input port: ``jlb_dp`` by 161.2 ps (from
``ep_seq_start_p`` to the window position counter), ``jlb_sched`` by 37.0 ps (from the
``STATUS_TIMEOUT`` register to the channel request registers) and ``jlb_snet_host`` by 13.6 ps.
The register block fell to -50.2 ps when the ``POWER_FAILS`` decode was added, and decoding the
fail log pop in the setup phase took it to +131.7 ps.

The crossing bound of `Synthesis Flow`_ was measured in a separate ``make synth`` run on four
threads, on the revision before the read beat count, the ``POWER_FAILS`` counter and the unit
timing fixes. With the crossings bounded, the worst path that ``tck`` captures is a crossing path
timed against the 2,222 ps bound, no longer the path from the TDO flop to ``jtag_tdo``. That run
gave the figures below for the two tops with both clocks.

.. list-table:: Synthesis with the crossing bound
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - ``jlb_top``
     - ``jlb_auth``
   * - Worst slack of the paths captured by ``tck`` (ps)
     - +1,946
     - +1,979
   * - Cells and flops
     - 190,329 and 47,118
     -
   * - Area (um²)
     - 29,237.8
     -
   * - WNS clk, estimate and ideal (ps)
     - +33 and +148.1
     -

Neither run has been repeated on this revision with both changes together.

Timing Margin
=============

The synthesis trades the slack of a met clock for area, so the worst paths of every run end
close to zero slack whatever their depth. The margin was therefore measured by running
``make synth`` once more with the ``clk`` period set to 1700 ps (588 MHz) in copies of both
constraint files. Every top in the table above still met the clock by the estimate, with its
area within 2.4 % of the 450 MHz result (``jlb_top`` 28,279.4 um², 4 ps of slack). The block
therefore had at least 500 ps of margin at 450 MHz before layout. This run and the path table
below were made on an earlier revision, before the unlock unit joined ``jlb_top``, the transmit
word of the endpoint was registered and the scheduler paired its pushes. They were not repeated
on the current revision.

The deepest logic found is the CRC-16 step over one 32-bit ring word. It is listed below with
its estimated slack at 450 MHz.

.. list-table:: Deepest paths at 450 MHz
   :header-rows: 1
   :widths: 16 30 38 8 8

   * - Unit
     - From, to
     - Logic
     - Cells
     - Slack (ps)
   * - ``jlb_ep``
     - ``node_ep_rx_flit_q`` (node), ``u_link.rx_crc_q``
     - Start-of-packet select, then the receive CRC step
     - 14
     - 3
   * - ``jlb_ep``
     - ``u_link.tx_rd_ptr_q``, ``u_link.tx_crc_q``
     - Transmit word select (header, buffer read, status or trailer), then the CRC step
     - 20
     - 27
   * - ``jlb_snet_host``
     - ``dom_pwr_on``, ``u_tx.crc_q``
     - Channel and replay buffer select, header build, then the CRC step
     - 22
     - 15
   * - ``jlb_snet_host``
     - ``u_rx.in_q``, ``u_rx.crc_q``
     - Receive CRC step
     - 14
     - 43

Layout and Sign-off
===================

Layout Flow
-----------

``make pnr`` lays out the whole ``jlb_top`` with the stock OpenROAD-flow-scripts flow on the
ASAP7 platform, with no reduction in size. The flow takes the netlist of the synthesis step, the
constraints of ``syn/jlb_top.sdc`` and the settings of ``syn/config.mk``. It times two corners,
WC (slow, 0.63 V, 100 °C) and BC (fast, 0.77 V, 25 °C), at 450 MHz on ``clk`` and 50 MHz on
``tck`` with the port delays and the crossing bound of `Synthesis Flow`_. The core is placed at
50% utilization and 62% placement density, and every failing end is repaired with a margin of
20 ps for setup and 10 ps for hold. The flow ends with its own last stage, which merges the
routed DEF with the layouts of the standard cells in KLayout and writes ``6_final.gds``. Only the
platform's fake macros may be left without a layout (``GDS_ALLOW_EMPTY``), and the block uses
none. The same settings take a single unit with
``syn/jlb_unit.sdc`` when ``PNR_TOPS`` names it.

The parts of ``make pnr`` can be run alone. Each part runs even when one before it fails, and the
last line names the parts that failed.

.. list-table:: Parts of make pnr
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Content
   * - ``make pnr-synth``
     - Synthesis of ``jlb_top`` and the tops of ``PNR_TOPS``
   * - ``make pnr-layout``
     - Floorplan, placement, clock tree, routing, the final report at both corners and the
       merged GDS
   * - ``make pnr-check``
     - ``scripts/check_pnr.py`` on the sign-off report and the GDS of each top
   * - ``make pnr-eq``
     - Equivalence proof of each routed netlist against its RTL
   * - ``make pnr-gl``
     - The reset check and one top-level test on the synthesized netlist

``syn/signoff.tcl`` writes ``signoff.rpt`` after the final report. It holds the worst and total
negative slack and the number of failing ends for setup and hold at each corner, the constrained
clock periods, the routed and unrouted signal nets, the violations left by the router and the
size of the die. ``scripts/check_pnr.py`` reads it and fails on a missing file, section or
figure, an unparsed line, negative slack, a failing end, a clock period other than 2,222 ps and
20,000 ps, an unrouted net or a router violation. The check also reads the GDS of each top and
fails when it is missing or empty, when its records do not run from a header to the end of the
library, or when it has no structure named after the top or that structure holds nothing.

The equivalence checker then proves the routed netlist equal to the RTL. The synthesized netlist
is run in the simulator twice. The first run starts every flop unknown, holds the resets for 40
cycles with every input at a known idle value, and requires every control output to be known
from the release of the resets for 200 ``clk`` cycles. The second run is the top-level test
``top_keyoff_one``, whose verdicts and measures must equal those of the same test on the RTL.

Layout Results
--------------

The figures below come from one ``make pnr`` run into an empty build folder, which passed in
1,761 s on four cores (synthesis 107 s, layout 1,288 s, equivalence proof 183 s, and the
gate-level runs with their case generation the rest). The run was made on the revision before
the read beat count, the ``POWER_FAILS`` counter and the unit timing fixes, and has not been
repeated on this revision. The timing at both corners is listed below (measured by
``make pnr``).

.. list-table:: Timing of the routed jlb_top
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - WC
     - BC
   * - Worst setup slack (ps)
     - +190.0
     - +928.7
   * - Worst hold slack (ps)
     - +46.1
     - +17.5
   * - Failing ends, setup and hold
     - 0
     - 0

The size, routing and sign-off checks are listed below (measured by ``make pnr``).

.. list-table:: Size and routing of jlb_top
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Die
     - 245.8 um x 245.8 um
   * - Standard cells, without fill and taps
     - 245,987 (47,118 flops)
   * - Cell area, utilization
     - 34,524 um², 59%
   * - Hold buffers inserted after the clock tree
     - 30,524
   * - Signal nets routed, unrouted
     - 249,032, 0
   * - Router DRC violations
     - 0
   * - Shortest ``clk`` period met at WC
     - 2,032 ps (492 MHz)
   * - Largest clock tree latency of ``clk``
     - 293 ps
   * - Equivalence proof of the routed netlist
     - equivalent, 183 s
   * - Control outputs unknown after reset
     - none of 15 groups
   * - ``top_keyoff_one`` on the synthesized netlist
     - passed, verdicts equal to the RTL

Most hold buffers sit on input paths. Every input has a minimum delay of 0, while the clock tree
reaches the capturing flops some 250 ps to 290 ps later, so each such path is padded.

The GDS merge joined the flow after that run. One ``make pnr`` run on a later revision, which
holds the read beat count, the ``POWER_FAILS`` counter and the unit timing fixes, wrote a
``6_final.gds`` of 277,864,916 bytes with 117 structures, in a merge of 53.5 s with a peak of
1.48 GB, and its GDS check passed. That run failed at ``make pnr-gl``, because the gate-level
file list lacked the in-run monitor of the top-level testbench. The list was fixed and ``make
pnr-gl`` alone then passed on the same build. The whole ``make pnr`` was not repeated.

The unit flow was run once on ``jlb_iso`` (``make pnr-layout pnr-check PNR_TOPS=jlb_iso``) and
passed, with 860 ps of setup slack and 14.5 ps of hold slack at the worst corners. No other unit
was laid out alone.

Sign-off Limits
---------------

The equivalence proof shows that every power-up state of the routed netlist acts as some
power-up state of the RTL at every output, with both clocks listed. It runs with the checker's
control rule off because of the two clocks, so it does not look for glitches on clocks and
resets or at the clock crossings. These are left to the constraints of `Synthesis Flow`_ and to
the simulation checkers of the synchronizers.

Only ``top_keyoff_one`` runs on the netlist, and it runs without timing. The netlist wrapper
offers the host and node probe points of the top-level testbench as idle signals, so cases that
use the link, channel or status-flip probes cannot run at gate level.

The reset check releases the resets in one order only (power-on, controller, TAP) with every
input idle. It catches only control flops that keep an unknown value through the reset. A copy
with the reset of the ``irq`` flop removed still passed, because that flop reloads a known value
while the reset is held.

``signoff.rpt`` does not show that every port has a minimum and a maximum delay. Both constraint
files set both on every port by construction (``jlb_unit.sdc`` from ``all_inputs`` and
``all_outputs``), which was checked by reading.

Synthesis reports 130 warnings that a ``clk`` edge can start and end a pulse on an asynchronous
reset through a register, in the endpoint and datapath units. One was read: in ``jlb_domain`` the
cluster reset synchronizer is cleared by ``rst_n`` combined with a flop output (the synchronized
power flag). Its pulse lasts at least one ``clk`` cycle and its release is timed as a removal
check in layout, so it was judged harmless. The others were not read one by one.

The fast corner's library carries a timing group on the A to Y arcs of XOR2 and XNOR2 that the
slow library lacks, and the timer passes it by with a warning. Its effect on the BC hold figures
was not measured.

The GDS check shows that the stream is whole and that the top is not empty. It does not compare
the GDS with the DEF, and no DRC or LVS deck beyond the router's own checks is run on it.
