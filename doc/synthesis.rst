===================================
Japonica-LBIST Synthesis and Layout
===================================

.. sectnum::

Flow
====

Synthesis
---------

``make synth`` synthesizes the full-size block (``jlb_top``) and every unit that is also built
alone. The cells are the RVT standard cells of the ASAP7 platform of OpenROAD-flow-scripts, at
the slow (SS) corner with NLDM timing, and the cells that the platform bars from use are barred
here as well. Registers keep their polarity, so the netlist can be proved against the RTL. Each
top gets its reports and netlist in ``build/synth/<top>/``, and ``build/synth/summary.txt``
holds one line for each top. The tools that run each step and their settings are described in
``tools/README.rst``.

Layout
------

``make pnr`` lays out the whole ``jlb_top`` with the stock OpenROAD-flow-scripts flow on the
ASAP7 platform, with no reduction in size. The flow takes the netlist of the synthesis step, the
constraints of ``syn/jlb_top.sdc`` and the settings of ``syn/config.mk``. It times two corners,
WC (slow, 0.63 V, 100 °C) and BC (fast, 0.77 V, 25 °C), with the constraints of `Constraints`_.
The core is placed at 50% utilization and 62% placement density, and every failing end is
repaired with a margin of 20 ps for setup and 10 ps for hold. The flow ends with its own last
stage, which merges the routed DEF with the layouts of the standard cells in KLayout and writes
``6_final.gds``. Only the platform's fake macros may be left without a layout
(``GDS_ALLOW_EMPTY``), and the block uses none. The same settings take a single unit with
``syn/jlb_unit.sdc`` when ``PNR_TOPS`` names it.

The parts of ``make pnr`` can be run alone. Each part runs even when one before it fails, and the
last line names the parts that failed. The parts are listed below.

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

Sign-off Checks
---------------

``syn/signoff.tcl`` writes ``signoff.rpt`` after the final report. It holds the worst and total
negative slack and the number of failing ends for setup and hold at each corner, the constrained
clock periods, the earliest and latest leaf latency of each clock at each corner, the number of
pins over the max-slew, max-capacitance and max-fanout limits at either corner with the worst
slack of each, the routed and unrouted signal nets, the violations left by the router and the
size of the die. ``scripts/check_pnr.py`` reads it and fails on a missing file, section or
figure, an unparsed line, negative slack, a failing end, a clock period other than 2,222 ps and
20,000 ps, a latest leaf that lags the reference register of the output minimum delays by more
than the constraint file allows, an earliest leaf before the latency that the input minimum
delays assume, an electrical violation,
a limit that no pin has, an unrouted net or a router violation. The check also reads the GDS of each top and
fails when it is missing or empty, when its records do not run from a header to the end of the
library, or when it has no structure named after the top or that structure holds nothing.

The equivalence checker then proves the routed netlist equal to the RTL. It shows that every
power-up state of the routed netlist acts as some power-up state of the RTL at every output,
with both clocks listed.

The synthesized netlist is then run in the simulator. The first run starts every flop unknown,
holds the resets for 40 cycles with every input at a known idle value, and requires every
control output to be known from the release of the resets for 200 ``clk`` cycles. Then each
top-level test of ``GL_TESTS`` runs on the RTL and on the netlist, and the verdicts and measures
of both runs must be equal. The list holds ``top_keyoff_one``, 16 group cases, 8
launch-on-shift cases and the chain capture cases ``top_chain_last_pattern`` and
``top_chain_every_s2``. The netlist
wrapper drives the probes of the top-level testbench on the ring links, the endpoint receive
flits, the controller reset and the program end pulse from the registers behind them, which keep
their RTL names in the netlist. The verification document (Group Cases on the Netlist) names the
12 group cases that cannot run at gate level.

Constraints
===========

Clocks and Port Delays
----------------------

The constraints are ``syn/jlb_top.sdc`` for the block and ``syn/jlb_unit.sdc`` for a unit
built alone, which takes the unit's name from ``DESIGN_NAME``. Both serve synthesis and layout.
Times are in ps. The clocks and port delays are listed below.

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
     - 50 MHz, JTAG, unrelated to ``clk``
   * - Input delay
     - max 30 %
     - Of the period of the port's clock, on every input
   * - Input delay
     - min 212 ps (``clk``), 82 ps (``tck``)
     - Insertion delay and clock to output time of the launching flop, on every input
   * - Output delay
     - max 30 %
     - Of the period of the port's clock, on every output
   * - Output delay
     - min -134 ps (``clk``), -94 ps (``tck``)
     - Against the clock arrival at a register of the block's own tree, so at each corner's own
       latency. Leaf latency spread and hold time of the capturing flop, on every output
   * - Input driver
     - ``BUFx2_ASAP7_75t_R``
     - On every input other than the clocks, asynchronous inputs included
   * - Clock driver
     - ``BUFx4_ASAP7_75t_R``
     - On ``clk`` and ``tck``, a buffer of the chip's clock tree
   * - Output load
     - 20 fF
     - On every output, a chip route of about 110 um at the flow's 0.173 fF/um and a flop input
   * - Max transition
     - 320 ps
     - The libraries' limit, applied to the whole design so that the ports are checked too
   * - Max fanout
     - 32
     - The libraries give none. 32 flop inputs and their wire stay well inside the 92 fF that
       the smallest buffer may drive

The JTAG ports (``jtag_*``, ``trst_n``) belong to ``tck`` and all other synchronous ports to
``clk``. Both constraint files set a minimum and a maximum delay on every port
(``jlb_unit.sdc`` from ``all_inputs`` and ``all_outputs``), asynchronous inputs included.

Minimum Port Delays
-------------------

Every port of the block meets a flop of the chip that sits on the same clock tree as the block's
own flops. The layout propagates the clocks through their trees, so a minimum delay of 0 would
let data launched at the port arrive a whole insertion delay before the capturing flop's clock,
and hold repair would pad every input path by that much.

The minimum input delay is the smallest leaf latency of that tree at the fast corner plus the
smallest clock to output time of the library's flops. The smallest latency is that of the fast
corner, so one value is safe at both corners. A figure that is too small leaves hold repair more
to do than needed, but never too little.

An output must hold until the largest leaf latency plus the hold time of the far flop, and both
grow at the slow corner. The minimum output delay is therefore taken against the clock arrival at a
register of the block's own tree (``-reference_pin``, the first rising edge register of the clock),
which the layout propagates at each corner. Because that register can be any leaf, the largest
spread of the leaf latencies is added, and so is the largest hold time of the library's flops at
either corner. Synthesis times with ideal clocks and reads the reference as the clock edge. The
sign-off check fails when the latest leaf lags the reference register by more than the spread
figure of the constraint file. Both constraint files use the figures below. The leaf latencies that they must
cover are listed after them.

.. list-table:: Figures of the minimum port delays
   :header-rows: 1
   :widths: 30 12 58

   * - Figure
     - Value
     - Source
   * - Smallest leaf latency, ``clk``
     - 180 ps
     - Below the smallest leaf latency of the routed ``jlb_top`` at the fast corner, for the
       input minimum
   * - Smallest leaf latency, ``tck``
     - 50 ps
     - The same for the ``tck`` tree
   * - Leaf latency spread, ``clk``
     - 60 ps
     - Largest lag of a leaf behind the reference register that the output minimum covers,
       checked by the sign-off check at each corner
   * - Leaf latency spread, ``tck``
     - 20 ps
     - The same for the ``tck`` tree
   * - Clock to output
     - 32 ps
     - Smallest clock to QN delay of the library's flops at the fast corner
   * - Hold time
     - 74 ps
     - Largest hold time of the library's flops at either corner (``DFFASRHQNx1`` at the slow
       corner). The largest at the fast corner is 34.6 ps, so the output check is about 40 ps
       stricter than needed there.

The leaf latencies of the routed ``jlb_top`` are listed below, from the sign-off report.

.. list-table:: Leaf latencies of the routed jlb_top (make pnr)
   :header-rows: 1
   :widths: 16 12 18 18 18 18

   * - Clock
     - Corner
     - Earliest leaf (ps)
     - Latest leaf (ps)
     - Reference register (ps)
     - Latest after reference (ps)
   * - ``clk``
     - WC
     - 388.4
     - 450.7
     - 395.5
     - 55.2, allowed 60
   * - ``clk``
     - BC
     - 213.4
     - 257.4
     - 222.5
     - 34.9, allowed 60
   * - ``tck``
     - WC
     - 110.1
     - 123.3
     - 110.5
     - 12.8, allowed 20
   * - ``tck``
     - BC
     - 59.2
     - 68.0
     - 59.7
     - 8.3, allowed 20

The reference register is the first rising edge register of each clock in the netlist. The
leaf spread of ``clk`` at the slow corner (62.3 ps from the earliest leaf to the latest) is wider
than the 60 ps of the constraints, so the check is made against the reference register, which is
what the minimum output delay is taken against.

Timing Exceptions
-----------------

Every exception of the constraint files is listed below with its reason. The constraint files
give the same reasons beside each command.

.. list-table:: Timing exceptions
   :header-rows: 1
   :widths: 30 24 46

   * - Paths
     - Exception
     - Reason
   * - Between ``clk`` and ``tck``, both ways
     - Maximum delay of 2222 ps, clock latency not counted
     - The capture register of the handshake crossing in the unlock unit loads only after the
       request toggle has passed the two synchronizer flops and two more delay flops. Its
       bundled data must therefore settle within the synchronizer's latency of two destination
       cycles (4,444 ps with ``clk`` as destination, 40,000 ps with ``tck``). The same bound on
       the synchronizer and reset synchronizer inputs keeps the request no later than its data.
   * - Between ``clk`` and ``tck``, both ways
     - No hold check
     - The two clocks come from unrelated sources, so no hold check between them means
       anything. The setup side is bounded instead of cut.
   * - From ``key_on``, ``key_off``, ``abort_req``
     - False path
     - Levels from other clock domains, read only by the first flop of the trigger synchronizer
   * - From ``dom_iso_ack``, ``dom_rst_ack``
     - False path
     - No timing relation to ``clk``, read only by the first flop of the acknowledge
       synchronizer of each isolation unit
   * - From ``dom_pwr_on``
     - False path
     - Changes at any time, read only by the first flop of the power synchronizer of each
       domain cluster
   * - From ``fuse_shadow_valid``
     - False path
     - Read only by the first flop of its synchronizer
   * - From ``por_n``, ``rst_n``
     - False path
     - Assert asynchronously and reach the controller and cluster flops only through reset
       synchronizers. The flops that ``por_n`` clears directly hold their reset values for at
       least two cycles after its release.
   * - From ``trst_n``
     - False path
     - Clears the TAP controller directly, with TMS held high around its release. Every other
       reader is a reset synchronizer.

Synthesis Results
=================

The figures below are measured by ``make synth`` at the slow corner on the current RTL and
constraints, for the whole block and each of its units, the March engine and repair chain
controller included. Three slack figures
are given for ``clk``. The estimate is the slack that synthesis predicts for the layout, with
wires, the clock tree and port buffers. The ideal figure is timed with ideal clocks and wires by
fan-out. The ``tck`` figure is the worst slack of the paths that ``tck`` captures, crossing paths
included under their bound, and is given for the two tops that hold the JTAG clock. A unit built
alone has 30% of the period as delay on every port, and the port drivers and loads of
`Clocks and Port Delays`_. Hold is not timed in synthesis. Every top is
built with the default values of its parameters, so every domain is taken to settle scan enable
in one clock period (``ScanEnOneCycle``). The synthesis of the 12 tops took 250.2 s in all with
four threads, by the run times of the summary, beside other jobs on the machine.

The results of every top are listed below.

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
     - 310,201
     - 71,673
     - 47,604.3
     - +35
     - +73.4
     - +1,935.0

   * - ``jlb_domain``
     - 46,693
     - 11,042
     - 7,286.9
     - +65
     - +258.2
     - -

   * - ``jlb_sched``
     - 67,095
     - 13,094
     - 9,627.5
     - +104
     - -10.2
     - -

   * - ``jlb_regs``
     - 17,409
     - 4,332
     - 2,558.2
     - +55
     - +3.6
     - -

   * - ``jlb_snet_host``
     - 32,906
     - 8,375
     - 4,996.2
     - +5
     - +52.3
     - -

   * - ``jlb_snet_node``
     - 1,315
     - 364
     - 197.8
     - +465
     - +569.7
     - -

   * - ``jlb_ep``
     - 20,675
     - 4,179
     - 3,114.4
     - +36
     - +37.4
     - -

   * - ``jlb_dp``
     - 20,497
     - 5,017
     - 3,116.3
     - +250
     - +274.2
     - -

   * - ``jlb_mbist``
     - 5,451
     - 1,429
     - 818.0
     - +309
     - +413.4
     - -

   * - ``jlb_bisr``
     - 607
     - 54
     - 78.7
     - +1,016
     - +1,111.1
     - -

   * - ``jlb_iso``
     - 219
     - 43
     - 32.3
     - +806
     - +792.2
     - -

   * - ``jlb_auth``
     - 3,963
     - 1,162
     - 689.3
     - +298
     - +601.4
     - +1,971.5

The scheduler built alone misses the ideal-clock figure on a path that starts at an input port
delayed by 30% of the period. The path is listed below.

.. list-table:: Unit that misses the ideal clock alone (make synth)
   :header-rows: 1
   :widths: 18 14 14 54

   * - Top
     - WNS ideal (ps)
     - WNS estimate (ps)
     - Worst path
   * - ``jlb_sched``
     - -10.2
     - +104
     - From the completion port of the group channel (``host_chan_cpl``) through the completion
       decode and the group's request select into the write pointer of the group completion FIFO

In ``jlb_top`` this path starts at a flop of the ring host, and the block meets both figures and
meets timing after routing (`Layout Results`_). The figure of this path moves by tens of
picoseconds with small changes elsewhere in the scheduler. The worst ideal paths of the endpoint
and the register block built alone also start at input ports (the receive flit port and
``apb_paddr``), and meet the clock with +37.4 ps and +3.6 ps. The miss of the scheduler is
listed among the known issues.

The session fetch checks the CRC-32 of each repair entry. Its steps over a beat, over a word,
over a beat of zeros and over the image length are linear, so each is a constant 32 by 32
matrix, computed at elaboration from the bit-serial form on each unit vector, and each result bit
is the parity of the masked input. The steps are written this way because synthesis builds the
bit-serial form as chains of up to 22 cells from a beat register to the CRC register, which is
too deep for the 450 MHz clock.

Failing-Chain Capture Cost
--------------------------

Release 1.4 adds failing-chain capture. The flops that the architecture expects it to add are
listed below. They bring ``jlb_top`` from the 60,863 flops of release 1.3 to about 71,000.

.. list-table:: Expected flops of failing-chain capture
   :header-rows: 1
   :widths: 50 16 34

   * - Part
     - Flops
     - Notes
   * - Chain parity register, chain snapshot and two chain buffer entries in the compare unit
     - 2,048
     - Per domain, 8,192 for the four domains
   * - Chain log of the register block
     - 2,048
     - Four vectors of 512 bits
   * - Chain drain control in the scheduler
     - about 100
     - The vector is built in each context's mask buffer, which adds no flops
   * - All
     - about 10,300
     -

The parity register adds one AND and one XOR per chain behind the registered scan-out and mask
bits. The chain registers of the endpoint and the chain log are read through 32-to-1 and 64-to-1
multiplexers of 32 bits into registered read paths.

The endpoint link holds the head slot's trailer word and code from the header on, so the slot
select stays out of the transmit CRC path.

``jlb_top`` holds 71,673 flops in `Synthesis Results`_, 10,810 more than the 60,863 of release
1.3, against the expected figure of about 71,000 above.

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
no other register in the cone. IEEE 1149.1 has TMS sampled on the first TCK edge after TRST*
rises, so no release synchronizer may sit in front of it. A waiver that matches nothing fails
the check.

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

``make resets`` passed on the netlist of `Synthesis Results`_ (310,201 cells and 71,673 flops),
with no refused pin or source besides the waived TAP. The reset and set pins of ``jlb_top`` are
listed below by kind of driver.

.. list-table:: Asynchronous reset and set pins of jlb_top (make resets)
   :header-rows: 1
   :widths: 76 24

   * - Driver of the pin
     - Pins
   * - Reset port
     - 232
   * - Last flop of a reset synchronizer
     - 21,858
   * - Logic ahead of a synchronizer's own flops
     - 6
   * - ``trst_n`` with the ``tck`` synchronizer output of ``por_n`` at the TAP, waived
     - 79
   * - Refused
     - 0
   * - All pins
     - 22,175

The unlock engine reset and the ``tck`` reset behind the TAP come from reset synchronizers
(``jlb_rst_sample`` and ``jlb_rst_sync``). The cluster reset of each domain is a
``jlb_rst_sample`` cleared at once by ``por_n`` alone, and the controller reset and a power-down
enter it as a sampled request, two edges after ``rst_n`` asserts or the synchronized power flag
falls. Its two stage flops in each domain are therefore counted with the reset ports. The six
pins behind logic are the first flops of the controller reset synchronizer (``por_n`` with
``rst_n``) and of the two synchronizers of the TAP reset on ``clk`` and ``tck`` (``trst_n`` with
``por_n``).

The sources of the inputs of registers reset by ``por_n`` alone are listed below, counted once
for each register and source.

.. list-table:: Inputs of registers reset by por_n alone (make resets)
   :header-rows: 1
   :widths: 76 24

   * - Source
     - Sources
   * - Register reset by ``por_n`` alone
     - 3,443
   * - Register reset through a synchronizer cleared by ``por_n`` alone
     - 2,967
   * - Synchronizer flop, register without reset, port
     - 449
   * - Refused
     - 0
   * - All sources
     - 6,859

The registers of the isolation controller, reset by ``por_n`` alone, read the endpoint's
isolation and restore requests and its handshake timeout (``ep_iso_isolate_req``,
``ep_iso_restore_req`` and ``cfg2_q``) and ``dom_rep_update`` of the repair chain. They are
accepted because the cluster reset samples ``rst_n`` and so does not clear those sources at once.

Layout Results
==============

The figures below come from one ``make pnr`` run on four cores, on the current RTL and
constraints, on a machine that ran two continuous integration runs beside it. Its synthesis of
``jlb_top`` took 168.3 s and gave the same cells, flops, area and slacks as ``make synth``
(`Synthesis Results`_). The layout steps took 1,099 s by the flow's logs, 253 s of them for the
GDS merge. The final report and the GDS merge were run again alone on the same routed layout.
The equivalence proof took 273 s, and the gate-level step, run as ``make pnr-gl`` on the same
netlist, passed in 978 s.

The timing of both corners in the sign-off report is listed below. The report gives a total
negative slack of 0 and no failing end, and the constrained clock periods are 2,222.0 ps for
``clk`` and 20,000.0 ps for ``tck``.

.. list-table:: Timing of the routed jlb_top (make pnr)
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Figure
     - WC setup
     - WC hold
     - BC setup
     - BC hold
   * - Worst slack (ps)
     - +588.1
     - +16.6
     - +1,078.4
     - +19.7

The electrical checks of the sign-off report, over both corners, are listed below.

.. list-table:: Electrical checks of the routed jlb_top (make pnr)
   :header-rows: 1
   :widths: 40 30 30

   * - Limit
     - Pins over the limit
     - Worst slack
   * - Max slew, 320 ps
     - 0
     - +60.0 ps
   * - Max capacitance, the libraries' pin limits
     - 0
     - +10.3 fF
   * - Max fanout, 32
     - 0
     - 0 (a net with exactly 32 loads)

The hold buffers inserted by hold repair, by the router's log, are listed below.

.. list-table:: Hold buffers inserted in jlb_top (make pnr)
   :header-rows: 1
   :widths: 40 20 20 20

   * - Constraints
     - After the clock tree
     - After global routing
     - Total
   * - Minimum port delays of `Minimum Port Delays`_
     - 36,541
     - 3,762
     - 40,303

The size and checks of the run are listed below.

.. list-table:: Size, routing and checks of jlb_top (make pnr)
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Die
     - 312.6 um square
   * - Instances, fill included
     - 734,253
   * - Routed signal nets
     - 378,835
   * - Unrouted nets
     - 0
   * - Router DRC violations
     - 0
   * - ``6_final.gds``
     - 438,682,352 bytes, 116 structures, 7,836,627 elements in the top structure
   * - Equivalence proof of the routed netlist
     - equivalent (exit 0)

The reset check of the synthesized netlist passed in 2 s, with every control output known for
200 cycles after the release. The top-level tests of the gate-level step are listed below. Each
passed on the RTL and on the netlist, and the verdicts and measures of the two runs were equal.

.. list-table:: Gate-level runs of jlb_top (make pnr)
   :header-rows: 1
   :widths: 40 12 12 18 18

   * - Test
     - Verdicts
     - Measures
     - RTL (s)
     - Netlist (s)
   * - ``top_keyoff_one``
     - 1
     - 7
     - 1
     - 3
   * - ``top_group_two``
     - 3
     - 25
     - 2
     - 4
   * - ``top_group_three``
     - 6
     - 40
     - 2
     - 6
   * - ``top_group_four``
     - 4
     - 20
     - 2
     - 5
   * - ``top_group_beside``
     - 6
     - 30
     - 2
     - 8
   * - ``top_group_memory``
     - 4
     - 19
     - 1
     - 9
   * - ``top_group_load_s0``
     - 8
     - 48
     - 6
     - 15
   * - ``top_group_load_s2``
     - 8
     - 48
     - 6
     - 16
   * - ``top_group_g3_two_members``
     - 3
     - 6
     - 1
     - 5
   * - ``top_group_error_attempt_limit``
     - 7
     - 8
     - 1
     - 6
   * - ``top_group_error_power_loss``
     - 8
     - 8
     - 2
     - 8
   * - ``top_group_error_reset_por``
     - 4
     - 9
     - 1
     - 8
   * - ``top_group_error_reset_rst``
     - 4
     - 9
     - 1
     - 7
   * - ``top_group_error_reset_trst``
     - 7
     - 9
     - 2
     - 8
   * - ``top_group_br3_iso_timeout``
     - 5
     - 7
     - 1
     - 6
   * - ``top_group_br4_over_budget``
     - 7
     - 7
     - 0
     - 5
   * - ``top_group_br4_powered_down``
     - 4
     - 6
     - 1
     - 3
   * - ``top_los_after_loc``
     - 7
     - 8
     - 2
     - 10
   * - ``top_los_group``
     - 4
     - 29
     - 1
     - 6
   * - ``top_los_abort_launch``
     - 3
     - 8
     - 2
     - 7
   * - ``top_los_abort_capture``
     - 3
     - 8
     - 1
     - 9
   * - ``top_los_stall_s0``
     - 4
     - 18
     - 4
     - 42
   * - ``top_los_late_seed``
     - 1
     - 8
     - 9
     - 35
   * - ``top_los_diag``
     - 40
     - 13
     - 61
     - 86
   * - ``top_los_tfaults300``
     - 300
     - 13
     - 86
     - 116
   * - ``top_chain_last_pattern``
     - 2
     - 13
     - 3
     - 9
   * - ``top_chain_every_s2``
     - 2
     - 14
     - 5
     - 16
   * - 16 group cases in all
     - 88
     - 299
     - 31
     - 119
   * - 8 launch-on-shift cases in all
     - 362
     - 105
     - 166
     - 311
   * - 2 chain capture cases in all
     - 4
     - 27
     - 8
     - 25
   * - All 27 tests
     - 455
     - 438
     - 206
     - 458

Limits
======

The limits of synthesis, layout and sign-off are listed below.

* The scheduler built alone misses the ideal clock by 10.2 ps (`Synthesis Results`_).
* Only the default ``ScanEnOneCycle`` of ``jlb_top``, with every domain settling scan enable in
  one clock period, was synthesized and laid out. A build with a domain that takes longer, for
  which the scheduler skips and the endpoint refuses launch-on-shift and settle 0 sessions, was
  not run.
* The minimum input delays take one clock latency for both corners, so hold repair at the slow
  corner still pads input paths. The minimum output delays take the largest hold time of the
  slow corner at both corners, about 40 ps more than the fast corner needs.
* The driving cells and loads of the ports stand for a chip that is not known. A chip route
  longer than about 110 um on an output, or a weaker driver on an input, is not covered.
* The equivalence proof runs with the checker's control rule off because of the two clocks, so
  it does not look for glitches on clocks and resets or at the clock crossings. These are left to
  the constraints and to the simulation checkers of the synchronizers.
* Only ``top_keyoff_one``, 16 group cases, 8 launch-on-shift cases and two chain capture cases
  run on the netlist, and they run without timing. A force on a probe of the netlist wrapper does not reach the netlist,
  and its channel, scheduler and endpoint abort probes are idle, so cases that force a ring link
  or the scheduler, or watch those probes, cannot run at gate level. No other top-level test has
  run there, and ``top_chain_last_pattern`` and ``top_chain_every_s2`` are the only failing-chain
  capture tests in the list. ``top_chain_log_full`` cannot run there, because it reads the scheduler's internal fail log push.
* The reset check releases the resets in one order only (power-on, controller, TAP) with every
  input idle. It catches only control flops that keep an unknown value through the reset. A copy
  with the reset of the ``irq`` flop removed still passed, because that flop reloads a known value
  while the reset is held.
* ``signoff.rpt`` does not show that every port has a minimum and a maximum delay. Both
  constraint files set both on every port by construction, which was checked by reading.
* The fast corner's library carries a timing group on the A to Y arcs of XOR2 and XNOR2 that the
  slow library lacks, and the timer passes it by with a warning. Its effect on the BC hold
  figures was not measured.
* The GDS check shows that the stream is whole and that the top is not empty. It does not
  compare the GDS with the DEF, and no DRC or LVS deck beyond the router's own checks is run on
  it.
* The reset structure query finds synchronizer flops by instance path and stage register name,
  and does not judge the polarity of reset nets. It does not read the synthesis warnings of a
  ``clk`` edge that can start and end a pulse on an asynchronous reset through a register, and
  those warnings were not counted on the final netlist.
