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
     - max 30 %
     - Of the period of the port's clock, on every input
   * - Input delay
     - min 82 ps (``clk``), 57 ps (``tck``)
     - Insertion delay and clock to output time of the launching flop, on every input
   * - Output delay
     - max 30 %
     - Of the period of the port's clock, on every output
   * - Output delay
     - min -82 ps (``clk``), -57 ps (``tck``)
     - Insertion delay and hold time of the capturing flop, on every output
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

Every port of the block meets a flop of the chip that sits on the same clock tree as the block's
own flops. The layout propagates the clocks through their trees, so a minimum delay of 0 would
let data launched at the port arrive a whole insertion delay before the capturing flop's clock,
and hold repair would pad every input path by that much. The minimum input delay is therefore
the insertion delay of the launching flop plus its clock to output time, and the minimum output
delay is the negative of the insertion delay of the capturing flop plus its hold time. Both
constraint files use the same figures, which hold at the fast corner and are listed below. At an input, a figure that is too small leaves hold repair more to do than needed, but
never too little. At an output, the capturing flop's clock is taken at the same lower bound, so
clock skew between the block's flop and the capturing flop is left to the timing of the chip.

.. list-table:: Figures of the minimum port delays
   :header-rows: 1
   :widths: 30 12 58

   * - Figure
     - Value
     - Source
   * - Insertion delay, ``clk``
     - 180 ps
     - Clock latency at the leaves of the routed ``jlb_top`` at the fast corner, about 195 to
       217 ps, less a margin for skew between the far flop and the block's flops
   * - Insertion delay, ``tck``
     - 50 ps
     - Clock latency at the leaves of the ``tck`` tree at the fast corner, about 53 ps
   * - Clock to output
     - 32 ps
     - Smallest clock to QN delay of the library's flops at the fast corner
   * - Hold time
     - 32 ps
     - Largest hold time of the library's flops at the fast corner

The insertion delays were read from the first layout of this release, which used estimates of
50 ps and 25 ps (`Layout Results`_). The clock latency of ``clk`` at the slow corner is 392 to
402 ps. The minimum delays apply at both corners, and at the slow corner the real launch is
later, so hold repair at that corner still pads input paths by the difference.

The JTAG ports (``jtag_*``, ``trst_n``) belong to ``tck`` and all other synchronous ports to
``clk``. The asynchronous inputs (``por_n``, ``rst_n``, ``trst_n``, ``key_on``, ``key_off``,
``abort_req``, ``dom_iso_ack``, ``dom_rst_ack`` and ``dom_pwr_on``) also get delays, and a false
path from the port. Each of them is read only by the first flop of its synchronizer, or clears
flops asynchronously and is released through a reset synchronizer. The constraint files give
the reason for every exception.

Synthesis Results
=================

The figures below are measured by ``make synth`` at the slow corner, for the whole block and
each of its units, the March engine and repair chain controller included. Three slack figures
are given for ``clk``. The estimate is the slack that synthesis predicts for the layout, with
wires, the clock tree and port buffers. The ideal figure is timed with ideal clocks and wires by
fan-out. The ``tck`` figure is the worst slack of the paths that ``tck`` captures, crossing paths
included under the bound of `Synthesis Flow`_, and is given for the two tops that hold the JTAG
clock. A unit built alone has 30% of the period as delay on every port. Hold is not timed in
synthesis. The run used two threads and took 150 s for the 12 tops, on the final RTL of release
1.2.

.. list-table:: Synthesis at the slow corner (make synth)
   :header-rows: 1
   :widths: 18 12 11 13 14 16 16

   * - Top
     - Cells
     - Flops
     - Area (um²)
     - WNS clk, estimate (ps)
     - WNS clk, ideal (ps)
     - WNS tck (ps)
   * - ``jlb_top``
     - 258,661
     - 60,823
     - 39,441.6
     - +9
     - +64.5
     - +1,936.3
   * - ``jlb_domain``
     - 37,899
     - 8,969
     - 5,905.4
     - +9
     - +122.0
     -
   * - ``jlb_sched``
     - 56,530
     - 12,757
     - 8,231.6
     - +73
     - -27.1
     -
   * - ``jlb_regs``
     - 9,051
     - 2,242
     - 1,369.6
     - +287
     - +202.7
     -
   * - ``jlb_snet_host``
     - 32,206
     - 8,375
     - 4,937.0
     - +11
     - -23.9
     -
   * - ``jlb_snet_node``
     - 1,293
     - 364
     - 196.2
     - +605
     - +643.7
     -
   * - ``jlb_ep``
     - 19,045
     - 4,171
     - 2,918.1
     - 0
     - -12.5
     -
   * - ``jlb_dp``
     - 12,933
     - 2,951
     - 1,967.6
     - +456
     - +296.5
     -
   * - ``jlb_mbist``
     - 5,354
     - 1,429
     - 808.7
     - +296
     - +297.7
     -
   * - ``jlb_bisr``
     - 602
     - 54
     - 78.4
     - +1,025
     - +1,040.9
     -
   * - ``jlb_iso``
     - 229
     - 43
     - 32.6
     - +853
     - +858.0
     -
   * - ``jlb_auth``
     - 3,895
     - 1,162
     - 683.4
     - +544
     - +404.0
     - +1,971.5

Three units built alone miss the ideal-clock figure, each on a path that starts at an input
port delayed by 30% of the period. The ring host misses it by 23.9 ps, from a command beat of a
request channel port through the channel select into the trailer CRC. The scheduler misses it
by 27.1 ps, from the group completion port through the decision that a member leaves and the
request condition of the group context into the beat sender's data register. The endpoint
misses it by 12.5 ps, from the receive flit port through the receive CRC of its link. By the
layout estimate the three are at +11 ps, +73 ps and 0 ps. In ``jlb_top`` each of these paths
starts at a flop, and the block meets both figures (+64.5 ps ideal, +9 ps by the estimate) and
meets timing after routing. The slack of these paths moves with edits that do not touch them:
the scheduler gave +64.1 ps before the last two changes of this release, the endpoint +121.2 ps
in an earlier run, and ``jlb_top`` itself gave -35.7 ps ideal on the RTL between those two
changes, on a path in the repair entry CRC of a session's table fetch. That CRC was then rebuilt
from constant matrices as balanced XOR trees (`Repair Entry CRC`_). The misses are listed among
the known issues of the README.

Repair Entry CRC
----------------

The session fetch checks the CRC-32 of each repair entry. Its steps over a beat, over a word and
over a beat of zeros are linear, so each is a constant 32 by 32 matrix, computed at elaboration
from the bit-serial form on each unit vector, and each result bit is the parity of the masked
input. Synthesis had built the bit-serial form as deep chains of full adders and XOR gates, up to
22 cells from a beat register to the CRC register. The function is unchanged, because a linear
map is fixed by its values on the unit vectors. The scheduler and top-level tests that check
repair entries against the model's CRC passed on the new form. ``jlb_top`` went from 260,764
cells and -35.7 ps ideal to 258,661 cells and +64.5 ps ideal in ``make synth``. Two later edits
built the unit vector of these matrices in a variable, for lint, and took the shift over the
image length from the same matrix function and parity helper in place of a function and loop of
its own. After each, ``make synth SYNTH_ONLY=jlb_top`` wrote a netlist byte for byte equal to
the one that ``make resets`` and ``make pnr`` had used, so their figures stand for it. The units
alone were not synthesized again after those edits.

March Engine and Repair Chain State
-----------------------------------

The March engine reads its setup block and enables from the endpoint registers, which refuse
writes while a session is active, and keeps no copy of them. Its read pipeline carries the
background, the inversion and the row and column bits of each read, and the expected word is
rebuilt from them at the compare. The repair chain controller selects each image bit from the
endpoint's image register one cycle ahead of its shift cycle, in place of shifting its own copy
of the image. The operation rate, the compare pipeline and the ports are unchanged.

The table below compares ``make synth`` of the affected tops on the release RTL and on this
revision, both run with two threads on the same constraints. The rows of these four tops in the
table above are from the second run. The other units, whose RTL did not change, keep the
figures of the release run.

.. list-table:: Removal of the copied state (make synth)
   :header-rows: 1
   :widths: 18 18 14 12 19 19

   * - Top
     - RTL
     - Cells
     - Flops
     - WNS clk, estimate (ps)
     - WNS clk, ideal (ps)
   * - ``jlb_top``
     - Release
     - 265,435
     - 63,984
     - +7
     - +63.3
   * - ``jlb_top``
     - This revision
     - 252,290
     - 58,972
     - +7
     - +164.2
   * - ``jlb_domain``
     - Release
     - 41,088
     - 10,200
     - +7
     - +199.4
   * - ``jlb_domain``
     - This revision
     - 37,782
     - 8,953
     - +30
     - +240.5
   * - ``jlb_mbist``
     - Release
     - 6,885
     - 2,156
     - +462
     - +380.0
   * - ``jlb_mbist``
     - This revision
     - 5,354
     - 1,429
     - +296
     - +297.7
   * - ``jlb_bisr``
     - Release
     - 1,773
     - 574
     - +1,042
     - +1,112.9
   * - ``jlb_bisr``
     - This revision
     - 602
     - 54
     - +1,025
     - +1,040.9

Each domain holds 1,247 fewer flops. The March engine drops the 343 flops of its setup copy and
the 384 of the six expected words in its read pipeline, and the repair chain controller drops
the 512 image bits and the 9 length bits of its copy for the one flop of the selected bit. The
worst ideal path of the March engine built alone is now its address step, from the element's
order bit to the last-address flag, at +297.7 ps against +422.0 ps on the release RTL. The
change did not touch that path, and the order bit drives more loads in the new netlist.
``make resets-query`` on the ``jlb_top`` netlist of this revision passes with 21,182 reset and
set pins, against 24,658 on the release RTL. All of the difference is in flops behind the
cluster reset synchronizers, and the 6,859 input sources of ``por_n`` registers are unchanged,
none refused. The tables of `Reset Structure`_ keep the figures of the release RTL. ``make pnr``
was not run again, so `Layout and Sign-off`_ also gives the figures of the release RTL.

After the group channel was added to the ring host, ``jlb_snet_host`` alone was synthesized
again with ``make synth SYNTH_ONLY=jlb_snet_host`` on two threads. Its figures are in the table
below. The other rows were not run again. ``make synth`` of ``jlb_top`` has not been run with
the scheduler driving the group channel, so the group logic of the whole block is not yet timed.

.. list-table:: Ring host with the group channel (make synth SYNTH_ONLY=jlb_snet_host)
   :header-rows: 1
   :widths: 18 12 11 13 14 16 16

   * - Top
     - Cells
     - Flops
     - Area (um²)
     - WNS clk, estimate (ps)
     - WNS clk, ideal (ps)
     - WNS tck (ps)
   * - ``jlb_snet_host``
     - 31,543
     - 8,282
     - 4,862.4
     - +25
     - +34.1
     -

The quiet timers before SYNC and GSYNC and the endpoint's first-SYNC flags were synthesized
with ``make synth SYNTH_ONLY="jlb_snet_host jlb_ep"`` on two threads. Their figures are in the
table below, and the other rows were not run again.

.. list-table:: Ring host and endpoint with the quiet time (make synth SYNTH_ONLY="jlb_snet_host jlb_ep")
   :header-rows: 1
   :widths: 18 12 11 13 14 16 16

   * - Top
     - Cells
     - Flops
     - Area (um²)
     - WNS clk, estimate (ps)
     - WNS clk, ideal (ps)
     - WNS tck (ps)
   * - ``jlb_snet_host``
     - 32,203
     - 8,371
     - 4,929.3
     - +7
     - +26.6
     -
   * - ``jlb_ep``
     - 19,047
     - 4,171
     - 2,918.3
     - +77
     - +121.2
     -

The timers and their compare sit behind one flag per destination, so the arbiter sees a flop.
The worst estimated path of the host now runs from ``dom_pwr_on`` through the header check of a
GSYNC to ``host_chan_req_ready``, and the worst ideal path is still the one from a channel's
command beat through the header word into the builder's CRC. A version that took the power
fall out of the header check moved that ideal path to -20.2 ps, although the path itself was
not changed, so it was not kept.

The session contexts and the group context of the scheduler send their request beats through
one module, ``jlb_sched_beat_tx``, in place of a copy of the beat registers in each.
``jlb_sched`` was synthesized with ``make synth SYNTH_ONLY=jlb_sched`` on two threads, on the
RTL just before this change and on the RTL with it. Both runs are given in the table below, and
the other rows were not run again.

.. list-table:: Scheduler with one request beat sender (make synth SYNTH_ONLY=jlb_sched)
   :header-rows: 1
   :widths: 18 18 14 12 12 13 13

   * - Top
     - RTL
     - Cells
     - Flops
     - Area (um²)
     - WNS clk, estimate (ps)
     - WNS clk, ideal (ps)
   * - ``jlb_sched``
     - Sender in each context
     - 58,564
     - 12,757
     - 8,587.4
     - +34
     - +137.6
   * - ``jlb_sched``
     - One sender module
     - 58,507
     - 12,757
     - 8,586.5
     - +67
     - +161.8

The flop count is unchanged, because the same registers were moved. In both runs the worst path
by the estimate and the worst with ideal clocks lie in the repair image CRC of a context's table
fetch, which the change did not touch, so the difference in slack is the spread of synthesis and
not a gain of the sender. No register of the sender is among the 200 worst endpoints of either
run. With the group leave rule of the design review added on top, ``jlb_sched`` gave +64.1 ps
ideal and +20 ps by the estimate (58,384 cells). Its worst path with ideal clocks then runs from
the group completion port, delayed by 30% of the period, through the decision that a member
leaves and the request condition of the group context into the sender's data register. In
``jlb_top`` that path starts at a flop of the ring host.

Reset Structure
===============

Rules
-----

The resets of the synthesized ``jlb_top`` are checked against the two rules below, which the
interface specification states for the design (Ports, Clocks and Resets).

* Every asynchronous reset or set pin of a register is driven by ``por_n``, ``rst_n`` or
  ``trst_n``, or by the last flop of a reset synchronizer (``jlb_rst_sync``, or
  ``jlb_rst_sample``, which samples a reset request on clock edges), through buffers and
  inverters only. Logic on a reset net is accepted only ahead of a reset synchronizer's own
  flops, and only when its inputs are reset ports and synchronizer outputs. Such an input
  asserts the synchronizer's output at once, and the output is released two edges after the
  input.
* Every data and enable input of a register reset by ``por_n`` alone comes from ports, from
  registers reset by ``por_n`` alone or not reset, from synchronizer flops, or from registers
  reset through a ``jlb_rst_sample`` that ``por_n`` alone clears. A register that ``rst_n``
  clears asynchronously is refused there.

The TAP controller is waived from the first rule in ``syn/reset_waivers.txt``. It is reset by
``trst_n`` and the output of the ``tck`` reset synchronizer of ``por_n`` through one gate, with
no other register in the cone, because IEEE 1149.1 has
TMS sampled on the first TCK edge after TRST* rises, so no release synchronizer may sit in front
of it. A waiver that matches nothing fails the check.

Query
-----

``make resets`` synthesizes ``jlb_top`` as ``make synth`` does and runs the query, and
``make resets-query`` runs it on a netlist already made (``RESETS_NETLIST``, for instance one of
reduced effort). The netlist is read as JSON with the pin directions of the libraries. The clear
and preset pins of each register cell are taken from the Liberty files, and the synchronizer
instances are listed from the RTL elaborated with one module per instance. The query
(``scripts/check_resets.py``) follows every reset net back through buffers and inverters, and
every register input back through logic to registers and ports. It writes
``build/resets/report.txt`` and fails on any refused pin or source.

Results
-------

The query was run on the ``jlb_top`` netlist of release 1.0 and on the netlist of this
revision, both from ``make synth`` at full effort, the latter by ``make resets`` on the final RTL
of the release. This revision also contains the memory BIST
engines and repair chain controllers, so its pin and source counts are larger. The table below
gives the reset and set pins by kind of driver.

.. list-table:: Asynchronous reset and set pins of jlb_top
   :header-rows: 1
   :widths: 52 24 24

   * - Driver of the pin
     - Release 1.0
     - This revision
   * - Reset port
     - 210
     - 232
   * - Last flop of a reset synchronizer
     - 13,865
     - 24,341
   * - Logic ahead of a synchronizer's own flops
     - 16
     - 6
   * - ``trst_n`` with ``por_n`` (release 1.0) or with its ``tck`` synchronizer output (this
       revision) at the TAP, waived
     - 79
     - 79
   * - Refused: output of a two-flop data synchronizer (unlock engine and ``tck`` resets)
     - 758
     - 0
   * - Refused: ``trst_n`` and ``por_n`` through a gate, not at the TAP
     - 2
     - 0
   * - All pins
     - 14,930
     - 24,658

The unlock engine reset and the ``tck`` reset behind the TAP now come from reset synchronizers
(``jlb_rst_sample`` and ``jlb_rst_sync``) in place of two-flop data synchronizers. The cluster
reset of each domain no longer has a gate in front of it. It is a ``jlb_rst_sample`` cleared at
once by ``por_n`` alone, and the controller reset and a power-down enter it as a sampled
request, two edges after ``rst_n`` asserts or the synchronized power flag falls. Its two stage
flops in each domain are therefore counted with the reset ports. The six pins left behind logic
are the first flops of the controller reset synchronizer (``por_n`` with ``rst_n``) and of the
two synchronizers of the TAP reset on ``clk`` and ``tck`` (``trst_n`` with ``por_n``).

The scheduler's repair request registers later moved from the controller reset to the
scheduler's sampled reset. ``make resets`` was run again on that RTL and passed with the same
counts in both tables, because both resets are driven by the last flop of a synchronizer. Its
netlist had the same 265,435 cells and 63,984 flops.

On the RTL of release 1.2, which adds the group stream and drops the copied state of the March
engines and repair chain controllers, ``make resets`` passed with 21,831 reset and set pins
(232 from reset ports, 21,514 from the last flop of a synchronizer, 6 behind logic ahead of a
synchronizer's own flops and 79 waived at the TAP) and 6,859 ``por_n`` register input sources,
none refused. The pin count fell because the removed copies were reset flops.
After the request beat sender of the scheduler was shared and a group member was made to leave
in the cycle its ENDED or an error completion of its own channel arrives, ``make resets``
passed with 21,835 reset and set pins (232 from reset ports, 21,518 from the last flop of a
synchronizer, 6 behind logic ahead of a synchronizer's own flops and 79 waived at the TAP) and
the same 6,859 ``por_n`` register input sources, none refused.
On the final RTL of release 1.2, with the group START dropped under a member's abort line and
the repair entry CRC built from matrices, ``make resets`` passed with the same counts (21,835
pins and 6,859 sources, none refused), on a netlist of 258,661 cells and 60,823 flops.

The next table gives the sources of the inputs of registers reset by ``por_n`` alone, counted
once for each register and source.

.. list-table:: Inputs of registers reset by por_n alone
   :header-rows: 1
   :widths: 52 24 24

   * - Source
     - Release 1.0
     - This revision
   * - Register reset by ``por_n`` alone
     - 3,439
     - 3,443
   * - Register reset through a synchronizer cleared by ``por_n`` alone
     - 0
     - 2,967
   * - Synchronizer flop, register without reset, port
     - 445
     - 449
   * - Refused: scheduler register that ``rst_n`` clears asynchronously (read port flops)
     - 672
     - 0
   * - Refused: unlock engine register reset by a data synchronizer (failure count)
     - 3
     - 0
   * - Refused: cluster register that ``rst_n`` clears asynchronously (isolation controller)
     - 2,288
     - 0

``make resets`` passes with no refused pin or source besides the waived TAP. The registers of
the isolation controller, reset by ``por_n`` alone, read the endpoint's isolation and restore
requests and its handshake timeout (``ep_iso_isolate_req``, ``ep_iso_restore_req`` and
``cfg2_q``) and ``dom_rep_update`` of the repair chain. Before the cluster reset sampled
``rst_n``, these 2,292 sources (573 in each domain) were refused, because the cluster reset
cleared them at once.

Synthesis gave 130 warnings that a ``clk`` edge can start and end a pulse on an asynchronous
reset through a register (20 listed and 110 more counted) for release 1.0. The listed ones name
registers of the endpoint and datapath and the stage register of the cluster reset
synchronizer, whose input then combined ``rst_n`` with the synchronized power flag. With the
power-down taken as a sampled request, synthesis of this revision gives none.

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
     - The reset check and the top-level tests of ``GL_TESTS`` on the synthesized netlist

``syn/signoff.tcl`` writes ``signoff.rpt`` after the final report. It holds the worst and total
negative slack and the number of failing ends for setup and hold at each corner, the constrained
clock periods, the routed and unrouted signal nets, the violations left by the router and the
size of the die. ``scripts/check_pnr.py`` reads it and fails on a missing file, section or
figure, an unparsed line, negative slack, a failing end, a clock period other than 2,222 ps and
20,000 ps, an unrouted net or a router violation. The check also reads the GDS of each top and
fails when it is missing or empty, when its records do not run from a header to the end of the
library, or when it has no structure named after the top or that structure holds nothing.

The equivalence checker then proves the routed netlist equal to the RTL. The synthesized netlist
is then run in the simulator. The first run starts every flop unknown, holds the resets for 40
cycles with every input at a known idle value, and requires every control output to be known
from the release of the resets for 200 ``clk`` cycles. Then each top-level test of ``GL_TESTS``
runs on the RTL and on the netlist, and the verdicts and measures of both runs must be equal.
The list holds ``top_keyoff_one`` and 16 group cases. The netlist wrapper drives the probes of
the top-level testbench on the ring links, the endpoint receive flits, the controller reset and
the program end pulse from the registers behind them, which keep their RTL names in the netlist.

Layout Results
--------------

The figures below come from one ``make pnr`` run on four cores, on the final RTL, constraints
and layout settings of release 1.2, with the gate-level list of 17 tests. It passed from start
to end in 1,371 s: 96 s for synthesis, 583 s for the layout and 71 s for its GDS merge, 129 s for
the equivalence proof and about 500 s for the gate-level step with the generation of its test
inputs, on a machine shared with other jobs. The timing of both corners in the sign-off report is listed
below (measured by ``make pnr``). The report gives a total negative slack of 0.

.. list-table:: Timing of the routed jlb_top (make pnr)
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Figure
     - WC setup
     - WC hold
     - BC setup
     - BC hold
   * - Worst slack (ps)
     - +620.1
     - +50.8
     - +1,124.6
     - +22.4

The constrained clock periods are 2,222.0 ps for ``clk`` and 20,000.0 ps for ``tck``. The hold
buffers inserted by hold repair are listed below, by the router's log. The first row is the last
run of release 1.0, which had a minimum delay of 0 on every port.

.. list-table:: Hold buffers inserted in jlb_top (make pnr)
   :header-rows: 1
   :widths: 40 20 20 20

   * - Constraints
     - After the clock tree
     - After global routing
     - Total
   * - Minimum port delay 0 (release 1.0)
     - 30,277
     - 6,390
     - 36,667
   * - Minimum port delays from estimated insertion delays (50 ps on ``clk``, 25 ps on
       ``tck``), first run of release 1.1
     - 26,535
     - 13,633
     - 40,168
   * - Minimum port delays of `Synthesis Flow`_, release 1.1
     - 18,302
     - 2,365
     - 20,667
   * - Minimum port delays of `Synthesis Flow`_, release 1.2 before the beat sender was shared
     - 17,393
     - 3,153
     - 20,546
   * - Minimum port delays of `Synthesis Flow`_, release 1.2 with the shared beat sender
     - 18,328
     - 3,057
     - 21,385
   * - Minimum port delays of `Synthesis Flow`_, release 1.2
     - 18,270
     - 3,191
     - 21,461

The size and checks of the run are listed below (measured by ``make pnr``).

.. list-table:: Size, routing and checks of jlb_top (make pnr)
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Die
     - 284.9 um square
   * - Instances, fill included
     - 620,633
   * - Unrouted nets
     - 0
   * - Router DRC violations
     - 0
   * - ``6_final.gds``
     - 361,344,052 bytes, 111 structures, 6,450,331 elements in the top structure
   * - Equivalence proof of the routed netlist
     - equivalent (exit 0)
   * - Reset check of the synthesized netlist
     - every control output known for 200 cycles after the release
   * - ``top_keyoff_one`` and 16 group cases on the synthesized netlist
     - passed, 89 verdicts and 292 measures equal to the RTL runs

An earlier run of this release, on the RTL before the last change of the ring host (power still
low from reset starts no quiet time), also passed the layout, the report check and the
equivalence proof. Its gate-level step failed: ``top_keyoff_one`` gave its verdict one cycle
later on the netlist than on the RTL, because the synchronized power flags still low after the
reset started the quiet time of every domain, and the netlist, started from unknown values,
left it one cycle apart from the RTL. That quiet time also delayed the first SYNC after every
reset by the response timeout. The change removed both, and the run above passed.

The gate-level step of the run above ran the list of 17 tests. An earlier ``make pnr-gl`` on the
netlist of ``make pnr-synth`` of the RTL before the last endpoint and fetch changes had passed
the same list in 435 s. The table below gives the step's figures in the run above (measured by
``make pnr``).

.. list-table:: Gate-level runs of jlb_top (make pnr)
   :header-rows: 1
   :widths: 40 60

   * - Run
     - Result
   * - Reset check of the synthesized netlist
     - every control output known for 200 cycles after the release, 2 s
   * - ``top_keyoff_one``
     - passed on both, 1 verdict and 5 measures equal, 1 s on the RTL and 5 s on the netlist
   * - 16 group cases
     - passed on both, 88 verdicts and 287 measures equal, 39 s on the RTL and 114 s on the
       netlist in all

The verification document (Group Cases on the Netlist) lists the group cases one by one and the
11 that cannot run at gate level.

Sign-off Limits
---------------

The equivalence proof shows that every power-up state of the routed netlist acts as some
power-up state of the RTL at every output, with both clocks listed. It runs with the checker's
control rule off because of the two clocks, so it does not look for glitches on clocks and
resets or at the clock crossings. These are left to the constraints of `Synthesis Flow`_ and to
the simulation checkers of the synchronizers.

Only ``top_keyoff_one`` and 16 group cases run on the netlist, and they run without timing. A
force on a probe of the netlist wrapper does not reach the netlist, and its channel, scheduler
and endpoint abort probes are idle, so cases that force a ring link or the scheduler, or watch
those probes, cannot run at gate level. No other top-level test has been tried there.

The reset check releases the resets in one order only (power-on, controller, TAP) with every
input idle. It catches only control flops that keep an unknown value through the reset. A copy
with the reset of the ``irq`` flop removed still passed, because that flop reloads a known value
while the reset is held.

``signoff.rpt`` does not show that every port has a minimum and a maximum delay. Both constraint
files set both on every port by construction (``jlb_unit.sdc`` from ``all_inputs`` and
``all_outputs``), which was checked by reading.

The fast corner's library carries a timing group on the A to Y arcs of XOR2 and XNOR2 that the
slow library lacks, and the timer passes it by with a warning. Its effect on the BC hold figures
was not measured.

The GDS check shows that the stream is whole and that the top is not empty. It does not compare
the GDS with the DEF, and no DRC or LVS deck beyond the router's own checks is run on it.
